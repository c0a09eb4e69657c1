// vtm_model_qr.cpp: bit-true reference model of the QR decomposition (vtm_model_qr) and of the
// rotation replay (vtm_model_replay), written from the specification chapter "QR decomposition
// by CORDIC" (doc/spec/qr.rst). Integer arithmetic only (int64_t holds every word of the
// specification: the widest is the 43-bit scaling accumulator). The column ordering of the next
// release (the chapter's section "Column ordering (next release)": vtm_model_col_order and
// vtm_model_qr_ord) is a separate entry point; vtm_model_qr and vtm_model_replay do not use it.
#include <cstdint>
#include <cstring>

#include "qr_tables.h"
#include "vtm_model.h"

namespace {

using namespace vtm_qr;

// floor(x / 2^k) without relying on the implementation-defined shift of negative numbers.
int64_t asr(int64_t x, int k) {
  if (k == 0) return x;
  const int64_t d = int64_t(1) << k;
  return (x >= 0) ? x / d : -((-x + d - 1) / d);
}

// rs(x, k): shift with round half up.
int64_t rs(int64_t x, int k) {
  if (k == 0) return x;
  return asr(x + (int64_t(1) << (k - 1)), k);
}

int64_t sat(int64_t x, int bits) {
  const int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (bits - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

int csd_p(const Csd& k) {
  int p = 0;
  for (int d = 0; d < k.ndig; ++d) p = k.pos[d] > p ? k.pos[d] : p;
  return p;
}

// Exact sum of the signed shifted terms: x * K * 2^P.
int64_t csd_acc(int64_t x, const Csd& k, int p) {
  int64_t acc = 0;
  for (int d = 0; d < k.ndig; ++d) acc += k.sign[d] * x * (int64_t(1) << (p - k.pos[d]));
  return acc;
}

// csd(x, K): same fraction as x, round half up.
int64_t csd(int64_t x, const Csd& k) {
  const int p = csd_p(k);
  return asr(csd_acc(x, k, p) + (int64_t(1) << (p - 1)), p);
}

// Direction bits of one tile, in the record's terms.
struct Rec {
  int nr;
  int nt;
  uint8_t im_coarse[4][4];      // [col][row]
  uint8_t im_dir[4][4][kIter2d];  // [col][row][n]
  uint8_t re_dir[4][kIter4d][kReDirBits];  // [col][n][b]
};

// ---------------------------------------------------------------------------------------------
// Micro-rotations. vec = true: vectoring, directions written to dir; else rotation, read.
// dir value 1 means s = -1.
// ---------------------------------------------------------------------------------------------
void micro_2d(int64_t& x, int64_t& y, uint8_t* dir, bool vec) {
  for (int n = 0; n < kIter2d; ++n) {
    if (vec) dir[n] = (y < 0) ? 1 : 0;
    const int s = dir[n] ? -1 : 1;
    const int64_t xn = x + s * rs(y, n);
    const int64_t yn = y - s * rs(x, n);
    x = xn;
    y = yn;
  }
}

// Householder 3D, i = n + 1; dir[n][0] from x2, dir[n][1] from x3.
void micro_h3(int64_t* x, uint8_t (*dir)[kReDirBits], bool vec) {
  for (int n = 0; n < kIterH3; ++n) {
    const int i = n + 1;
    if (vec) {
      dir[n][0] = (x[1] < 0) ? 1 : 0;
      dir[n][1] = (x[2] < 0) ? 1 : 0;
    }
    const int s1 = dir[n][0] ? -1 : 1;
    const int s2 = dir[n][1] ? -1 : 1;
    int64_t a[3];
    int64_t b[3];
    for (int k = 0; k < 3; ++k) {
      a[k] = rs(x[k], i - 1);
      b[k] = rs(x[k], 2 * i - 1);
    }
    const int64_t x1 = x[0] - b[0] + s1 * a[1] + s2 * a[2];
    const int64_t x2 = x[1] - s1 * a[0] - s1 * s2 * b[2];
    const int64_t x3 = x[2] - s2 * a[0] - s1 * s2 * b[1];
    x[0] = x1;
    x[1] = x2;
    x[2] = x3;
  }
}

// 4D, shifts kShift4d; dir[n][b] from x(b+2).
void micro_4d(int64_t* x, uint8_t (*dir)[kReDirBits], bool vec) {
  for (int n = 0; n < kIter4d; ++n) {
    const int i = kShift4d[n];
    if (vec) {
      for (int b = 0; b < 3; ++b) dir[n][b] = (x[b + 1] < 0) ? 1 : 0;
    }
    const int s1 = dir[n][0] ? -1 : 1;
    const int s2 = dir[n][1] ? -1 : 1;
    const int s3 = dir[n][2] ? -1 : 1;
    int64_t r[4];
    for (int k = 0; k < 4; ++k) r[k] = rs(x[k], i);
    const int64_t x1 = x[0] + s1 * r[1] + s2 * r[2] + s3 * r[3];
    const int64_t x2 = x[1] - s1 * r[0] - s3 * r[2] + s2 * r[3];
    const int64_t x3 = x[2] - s2 * r[0] + s3 * r[1] - s1 * r[3];
    const int64_t x4 = x[3] - s3 * r[0] - s2 * r[1] + s1 * r[2];
    x[0] = x1;
    x[1] = x2;
    x[2] = x3;
    x[3] = x4;
  }
}

// Rotation of one complex pair in an Im pass: micro-rotations, K2, output inverse coarse
// rotation, saturation to W.
void rot_im(int64_t* p, const uint8_t* dir, bool coarse) {
  int64_t x = p[0];
  int64_t y = p[1];
  micro_2d(x, y, const_cast<uint8_t*>(dir), false);
  x = csd(x, kK2);
  y = csd(y, kK2);
  if (coarse) {
    x = -x;
    y = -y;
  }
  p[0] = sat(x, kWBits);
  p[1] = sat(y, kWBits);
}

const Csd& proc_const(Proc proc) { return proc == k2d ? kK2 : (proc == kH3 ? kK3 : kK4); }

// Rotation of one real vector of m+1 components in a Re pass.
void rot_re(int64_t* v, int m, Proc proc, uint8_t (*dir)[kReDirBits]) {
  if (proc == k2d) {
    uint8_t d[kIter2d];
    for (int n = 0; n < kIter2d; ++n) d[n] = dir[n][0];
    micro_2d(v[0], v[1], d, false);
  } else if (proc == kH3) {
    micro_h3(v, dir, false);
  } else {
    micro_4d(v, dir, false);
  }
  for (int k = 0; k <= m; ++k) v[k] = sat(csd(v[k], proc_const(proc)), kWBits);
}

// The low 16 bits of an int as a two's complement code (a 16-bit sample wire).
int64_t code16(int v) {
  const int64_t u = static_cast<int64_t>(static_cast<uint32_t>(v) & 0xFFFFu);
  return u >= 0x8000 ? u - 0x10000 : u;
}

// |x| of a 16-bit sample code, 0 .. 32768 (exact: the code -32768 gives 32768).
int64_t abs16(int v) {
  const int64_t c = code16(v);
  return c < 0 ? -c : c;
}

bool legal_sizes(int nr, int nt) {
  return nt >= 1 && nt <= VTM_NT_MAX && nr >= nt && nr <= VTM_NR_MAX;
}

// The y part of every pass (the rotation replay), on y[row][re/im] in W words.
void replay_y(const Rec& rec, int64_t (*yw)[2]) {
  const PassList& pl = kPassTable[rec.nr - 1][rec.nt - 1];
  for (int p = 0; p < pl.npass; ++p) {
    const Pass& ps = pl.pass[p];
    const int j = ps.col;
    if (ps.kind == kIm) {
      for (int i = j; i < rec.nr; ++i) rot_im(yw[i], rec.im_dir[j][i], rec.im_coarse[j][i] != 0);
    } else {
      const int m = rec.nr - 1 - j;
      for (int part = 0; part < 2; ++part) {
        int64_t v[4];
        for (int k = 0; k <= m; ++k) v[k] = yw[j + k][part];
        rot_re(v, m, ps.proc, const_cast<uint8_t (*)[kReDirBits]>(rec.re_dir[j]));
        for (int k = 0; k <= m; ++k) yw[j + k][part] = v[k];
      }
    }
  }
}

int z_out(int64_t w) { return static_cast<int>(sat(rs(w, kFrac - kRzFrac), kRzBits)); }

int r_out(int64_t w, const Csd& k) {
  const int p = csd_p(k);
  const int sh = p + kFrac - kRzFrac;
  return static_cast<int>(sat(asr(csd_acc(w, k, p) + (int64_t(1) << (sh - 1)), sh), kRzBits));
}

void put_bits(int* words, int pos, uint32_t val, int nbits) {
  for (int b = 0; b < nbits; ++b) {
    if ((val >> b) & 1u) words[(pos + b) / 32] |= static_cast<int>(1u << ((pos + b) % 32));
  }
}

uint32_t get_bits(const int* words, int pos, int nbits) {
  uint32_t v = 0;
  for (int b = 0; b < nbits; ++b) {
    const uint32_t w = static_cast<uint32_t>(words[(pos + b) / 32]);
    v |= ((w >> ((pos + b) % 32)) & 1u) << b;
  }
  return v;
}

void pack(const Rec& rec, int* words) {
  std::memset(words, 0, sizeof(int) * VTM_DIRREC_WORDS);
  for (int j = 0; j < 4; ++j) {
    for (int n = 0; n < kIter4d; ++n) {
      for (int b = 0; b < kReDirBits; ++b) {
        put_bits(words, kReRecBits * j + kReDirBits * n + b, rec.re_dir[j][n][b], 1);
      }
    }
  }
  for (int j = 0; j < 4; ++j) {
    for (int i = 0; i < 4; ++i) {
      const int base = kImBase + kImRecBits * (4 * j + i);
      for (int n = 0; n < kIter2d; ++n) put_bits(words, base + n, rec.im_dir[j][i][n], 1);
      put_bits(words, base + kIter2d, rec.im_coarse[j][i], 1);
    }
  }
  put_bits(words, kNtPos, static_cast<uint32_t>(rec.nt), 3);
  put_bits(words, kNrPos, static_cast<uint32_t>(rec.nr), 3);
}

void unpack(const int* words, Rec& rec) {
  std::memset(&rec, 0, sizeof(rec));
  for (int j = 0; j < 4; ++j) {
    for (int n = 0; n < kIter4d; ++n) {
      for (int b = 0; b < kReDirBits; ++b) {
        rec.re_dir[j][n][b] =
            static_cast<uint8_t>(get_bits(words, kReRecBits * j + kReDirBits * n + b, 1));
      }
    }
  }
  for (int j = 0; j < 4; ++j) {
    for (int i = 0; i < 4; ++i) {
      const int base = kImBase + kImRecBits * (4 * j + i);
      for (int n = 0; n < kIter2d; ++n) {
        rec.im_dir[j][i][n] = static_cast<uint8_t>(get_bits(words, base + n, 1));
      }
      rec.im_coarse[j][i] = static_cast<uint8_t>(get_bits(words, base + kIter2d, 1));
    }
  }
  rec.nt = static_cast<int>(get_bits(words, kNtPos, 3));
  rec.nr = static_cast<int>(get_bits(words, kNrPos, 3));
}

}  // namespace

extern "C" int vtm_model_qr(int nr, int nt, int modu, const int* h, int ny, const int* y, int* r,
                            int* z, int* dirrec) {
  if (!legal_sizes(nr, nt) || ny < 0 || ny > VTM_Y_PER_TILE || modu < 0 || modu > 3) return -1;
  Rec rec;
  std::memset(&rec, 0, sizeof(rec));
  rec.nr = nr;
  rec.nt = nt;
  const int up = kFrac - kSampleFrac;
  int64_t a[4][4][2] = {};   // H[i][k] in W words
  int64_t yw[4][4][2] = {};  // y_v[i] in W words: [v][i]
  for (int i = 0; i < nr; ++i) {
    for (int k = 0; k < nt; ++k) {
      for (int part = 0; part < 2; ++part) {
        a[i][k][part] = code16(h[2 * (i * nt + k) + part]) * (int64_t(1) << up);
      }
    }
  }
  for (int v = 0; v < ny; ++v) {
    for (int i = 0; i < nr; ++i) {
      for (int part = 0; part < 2; ++part) {
        yw[v][i][part] = code16(y[2 * (v * nr + i) + part]) * (int64_t(1) << up);
      }
    }
  }

  const PassList& pl = kPassTable[nr - 1][nt - 1];
  for (int p = 0; p < pl.npass; ++p) {
    const Pass& ps = pl.pass[p];
    const int j = ps.col;
    if (ps.kind == kIm) {
      for (int i = j; i < nr; ++i) {
        int64_t x = a[i][j][0];
        int64_t yy = a[i][j][1];
        const bool coarse = x < 0;
        if (coarse) {
          x = -x;
          yy = -yy;
        }
        rec.im_coarse[j][i] = coarse ? 1 : 0;
        micro_2d(x, yy, rec.im_dir[j][i], true);
        a[i][j][0] = sat(csd(x, kK2), kWBits);
        a[i][j][1] = 0;
        for (int k = j + 1; k < nt; ++k) rot_im(a[i][k], rec.im_dir[j][i], coarse);
      }
    } else {
      const int m = nr - 1 - j;
      int64_t v[4];
      for (int k = 0; k <= m; ++k) v[k] = a[j + k][j][0];
      if (ps.proc == k2d) {
        uint8_t d[kIter2d];
        micro_2d(v[0], v[1], d, true);
        for (int n = 0; n < kIter2d; ++n) rec.re_dir[j][n][0] = d[n];
      } else if (ps.proc == kH3) {
        micro_h3(v, rec.re_dir[j], true);
      } else {
        micro_4d(v, rec.re_dir[j], true);
      }
      a[j][j][0] = sat(csd(v[0], proc_const(ps.proc)), kWBits);
      for (int k = 1; k <= m; ++k) a[j + k][j][0] = 0;
      for (int c = j + 1; c < nt; ++c) {
        for (int part = 0; part < 2; ++part) {
          int64_t u[4];
          for (int k = 0; k <= m; ++k) u[k] = a[j + k][c][part];
          rot_re(u, m, ps.proc, rec.re_dir[j]);
          for (int k = 0; k <= m; ++k) a[j + k][c][part] = u[k];
        }
      }
    }
  }
  // The y part of the passes is exactly the replay (no y operation reads H or another y).
  for (int v = 0; v < ny; ++v) replay_y(rec, yw[v]);

  for (int i = 0; i < VTM_NT_MAX; ++i) {
    for (int k = 0; k < VTM_NT_MAX; ++k) {
      for (int part = 0; part < 2; ++part) {
        int val = 0;
        if (i < nt && k < nt && k >= i && !(k == i && part == 1)) {
          val = r_out(a[i][k][part], kNorm[modu]);
        }
        r[2 * (VTM_NT_MAX * i + k) + part] = val;
      }
    }
  }
  for (int v = 0; v < VTM_Y_PER_TILE; ++v) {
    for (int i = 0; i < VTM_NT_MAX; ++i) {
      for (int part = 0; part < 2; ++part) {
        z[2 * (VTM_NT_MAX * v + i) + part] = (v < ny && i < nt) ? z_out(yw[v][i][part]) : 0;
      }
    }
  }
  pack(rec, dirrec);
  return 0;
}

extern "C" int vtm_model_replay(int nr, int nt, const int* dirrec, const int* y, int* z) {
  if (!legal_sizes(nr, nt)) return -1;
  Rec rec;
  unpack(dirrec, rec);
  if (rec.nr != nr || rec.nt != nt) return -1;
  int64_t yw[4][2] = {};
  for (int i = 0; i < nr; ++i) {
    for (int part = 0; part < 2; ++part) {
      yw[i][part] = code16(y[2 * i + part]) * (int64_t(1) << (kFrac - kSampleFrac));
    }
  }
  replay_y(rec, yw);
  for (int i = 0; i < VTM_NT_MAX; ++i) {
    for (int part = 0; part < 2; ++part) z[2 * i + part] = (i < nt) ? z_out(yw[i][part]) : 0;
  }
  return 0;
}

extern "C" int vtm_model_col_order(int nr, int nt, const int* h, int* metric, int* perm) {
  if (!legal_sizes(nr, nt) || h == nullptr || perm == nullptr) return -1;
  // Metric of column k: the sum over the rows of |Re H[i][k]| + |Im H[i][k]| of the codes.
  int64_t m[VTM_NT_MAX] = {};
  for (int k = 0; k < nt; ++k) {
    for (int i = 0; i < nr; ++i) {
      m[k] += abs16(h[2 * (i * nt + k)]) + abs16(h[2 * (i * nt + k) + 1]);
    }
  }
  // Position of column k: the number of columns q that come before it, i.e. with a smaller
  // metric, or an equal metric and a lower index (ascending metric, ties by column index).
  // Positions at and above nt keep their own index.
  int pos[VTM_NT_MAX];
  for (int k = 0; k < VTM_NT_MAX; ++k) pos[k] = k;
  for (int k = 0; k < nt; ++k) {
    int before = 0;
    for (int q = 0; q < nt; ++q) {
      if (m[q] < m[k] || (m[q] == m[k] && q < k)) ++before;
    }
    pos[k] = before;
  }
  for (int k = 0; k < VTM_NT_MAX; ++k) perm[pos[k]] = k;
  if (metric != nullptr) {
    for (int k = 0; k < VTM_NT_MAX; ++k) metric[k] = k < nt ? static_cast<int>(m[k]) : 0;
  }
  return 0;
}

extern "C" int vtm_model_qr_ord(int nr, int nt, int modu, int col_order, const int* h, int ny,
                                const int* y, int* r, int* z, int* dirrec, int* perm) {
  if (col_order < 0 || col_order > 1 || !legal_sizes(nr, nt) || h == nullptr) return -1;
  int pm[VTM_NT_MAX];
  for (int p = 0; p < VTM_NT_MAX; ++p) pm[p] = p;
  if (col_order == 1 && vtm_model_col_order(nr, nt, h, nullptr, pm) != 0) return -1;
  // H with its columns in the order pm: column p of the ordered H is column pm[p] of H.
  int hp[VTM_NR_MAX * VTM_NT_MAX * 2];
  for (int i = 0; i < nr; ++i) {
    for (int p = 0; p < nt; ++p) {
      for (int part = 0; part < 2; ++part) {
        hp[2 * (i * nt + p) + part] = h[2 * (i * nt + pm[p]) + part];
      }
    }
  }
  const int rc = vtm_model_qr(nr, nt, modu, hp, ny, y, r, z, dirrec);
  if (rc == 0 && perm != nullptr) {
    for (int p = 0; p < VTM_NT_MAX; ++p) perm[p] = pm[p];
  }
  return rc;
}
