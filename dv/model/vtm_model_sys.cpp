// vtm_model_sys.cpp: job-level part of the transaction model (vtm_model_sys.h), written from the
// specification chapters "Descriptors and rings", "Registers" and "Memory formats". The
// arithmetic of each tile and vector is that of vtm_model_qr and vtm_model_detect. A group of G
// vectors sharing one H is tiled as the block tiles it: one TILE_H tile (H and the first
// min(G, Y_PER_TILE) y vectors), then TILE_Y tiles of up to Y_PER_TILE y vectors. The z of a
// TILE_Y vector is vtm_model_qr's z for that y with the group's H (the rotation replay is
// bit-exact with the QR engine's y path); vtm_model_replay with the TILE_H tile's record must
// give the same z, and a difference counts as a model error.
// Column ordering (next release, vtm_sys_col_order_cfg): off after vtm_sys_init, as the block is
// built (descriptor word 13 must be 0). When it is on, a job with word 13 bit 0 (COL_ORDER) set
// gets one column permutation per H group (vtm_model_qr_ord, for the TILE_H and the TILE_Y tiles
// of the group alike), is detected in the ordered layer order, and its LLR bytes are put back in
// the original layer order before they are expected in memory.
#include "vtm_model_sys.h"

#include <cstdint>
#include <cstdio>
#include <map>
#include <unordered_map>
#include <vector>

#include "vtm_model.h"

namespace {

constexpr uint64_t kAddrMask = (uint64_t(1) << 40) - 1;
constexpr int kDescBytes = 64;
constexpr int kBurstMax = 16;
constexpr uint64_t k4KB = 4096;
constexpr int kGMax = 4096;
constexpr uint32_t kPreprocColOrder = 1u;  // descriptor word 13 bit 0 (next release)

// Status codes (vtm_status_e) and ring states (vtm_ring_state_e) of the package.
enum Status { ST_PENDING = 0, ST_OK, ST_BAD_DESC, ST_DESC_ERR, ST_RD_ERR, ST_WR_ERR, ST_ABORTED };
enum State { RING_IDLE = 0, RING_RUNNING, RING_DRAINING, RING_ABORTING, RING_STOPPED, RING_HALTED };

// Descriptor word offsets.
enum {
  DW_SIZES = 0,
  DW_FLAGS = 1,
  DW_GROUP = 2,
  DW_COUNT = 3,
  DW_LLR = 4,
  DW_H_BASE = 5,
  DW_Y_BASE = 6,
  DW_LLR_BASE = 7,
  DW_BASE_HI = 8,
  DW_H_STRIDE = 9,
  DW_Y_STRIDE = 10,
  DW_JOB_TAG = 11,
  DW_RSVD_APRIORI = 12,
  DW_RSVD_PREPROC = 13,
  DW_STATUS = 14,
  DW_RSVD_15 = 15
};

struct ErrWin {
  uint64_t base;
  uint64_t size;
  int dir;
  int resp;
};

struct Exp {
  uint64_t addr;
  int value;
  int flag;
};

struct Region {
  uint64_t addr;
  int nbytes;
};

struct Desc {
  uint32_t w[16];
  int nt, nr, modu, k, g, count, scale, clip, flags, tag;
  int col_order;  // word 13 bit 0, used only when the model is configured with the ordering
  uint64_t h_base, y_base, llr_base;
  uint32_t h_stride, y_stride;
};

struct Job {
  int ring = 0;
  int index = 0;
  uint64_t desc_addr = 0;
  Desc d{};
  int status = ST_PENDING;
  bool counted = false;
  bool confirmed = false;
  bool valid_desc = false;
  std::vector<Region> ins;
  std::vector<Exp> exp;
  std::vector<std::vector<int>> llr;  // per vector, nt*m bytes
  // Per vector, what the lane receives and returns (for the capture checks): R of its group,
  // its z, the final survivor list and the counts {dp_used, relaxed_fills}.
  std::vector<std::vector<int>> vec_r;
  std::vector<std::vector<int>> vec_z;
  std::vector<std::vector<int>> vec_surv;
  std::vector<std::vector<int>> vec_counts;
  std::vector<std::vector<int>> vec_perm;  // per vector, the column permutation of its group
};

struct Ring {
  uint64_t base = 0;
  int size = 0;
  int prod = 0;
  int cons = 0;
  int state = RING_IDLE;
  int err_code = 0;
  uint64_t err_addr = 0;
  int err_src = VTM_SYS_ERRADDR_EXACT;
  int err_job = -1;
  uint32_t done_count = 0;
  int llr_inv = 0;
  int evt_done = VTM_SYS_EVT_NO;
  int evt_err = VTM_SYS_EVT_NO;
  std::vector<int> counted;
};

struct Model {
  int axi_bytes = 16;
  int k_max = 16;
  int mod_max = 3;
  int num_rings = 8;
  std::unordered_map<uint64_t, uint8_t> mem;
  std::vector<ErrWin> wins;
  Ring rings[VTM_SYS_RINGS];
  std::vector<Job> jobs;
  std::map<uint64_t, Exp> exp;  // every byte the block is expected to write
  std::vector<Exp> exp_flat;    // snapshot for vtm_sys_exp_get
  bool exp_flat_valid = false;
  bool col_order = false;  // the block of the next release: word 13 bit 0 accepted
};

Model g_m;

uint64_t am(uint64_t a) { return a & kAddrMask; }

int rd8(uint64_t a) {
  auto it = g_m.mem.find(am(a));
  return it == g_m.mem.end() ? 0 : it->second;
}

uint32_t rd32(uint64_t a) {
  return uint32_t(rd8(a)) | (uint32_t(rd8(a + 1)) << 8) | (uint32_t(rd8(a + 2)) << 16) |
         (uint32_t(rd8(a + 3)) << 24);
}

int sext16(uint32_t v) { return int(int16_t(uint16_t(v & 0xFFFF))); }

bool overlap(uint64_t a, uint64_t n, uint64_t b, uint64_t m) { return a < b + m && b < a + n; }

// Read fetch [addr, addr+nbytes): the block reads whole aligned beats; true if any beat fails.
bool read_fails(uint64_t addr, int nbytes) {
  const uint64_t bb = uint64_t(g_m.axi_bytes);
  const uint64_t lo = am(addr) & ~(bb - 1);
  const uint64_t hi = (am(addr) + uint64_t(nbytes) + bb - 1) & ~(bb - 1);
  for (const ErrWin& w : g_m.wins)
    if (w.dir == 0 && overlap(lo, hi - lo, w.base, w.size)) return true;
  return false;
}

// ARADDR of the first failing burst of a failing fetch, with bursts split at 16 beats and at
// 4 KB boundaries from the aligned-down start.
uint64_t first_failing_burst(uint64_t addr, int nbytes) {
  const uint64_t bb = uint64_t(g_m.axi_bytes);
  uint64_t s = am(addr) & ~(bb - 1);
  const uint64_t e = (am(addr) + uint64_t(nbytes) + bb - 1) & ~(bb - 1);
  while (s < e) {
    uint64_t len = e - s;
    if (len > kBurstMax * bb) len = kBurstMax * bb;
    const uint64_t to4k = k4KB - (s % k4KB);
    if (len > to4k) len = to4k;
    for (const ErrWin& w : g_m.wins)
      if (w.dir == 0 && overlap(s, len, w.base, w.size)) return s;
    s += len;
  }
  return am(addr) & ~(bb - 1);
}

bool write_fails(uint64_t addr, uint64_t nbytes) {
  for (const ErrWin& w : g_m.wins)
    if (w.dir == 1 && overlap(am(addr), nbytes, w.base, w.size)) return true;
  return false;
}

int mbits(int modu) { return 2 * (modu + 1); }

Desc decode(uint64_t a) {
  Desc d{};
  for (int i = 0; i < 16; ++i) d.w[i] = rd32(a + 4 * i);
  d.nt = int(d.w[DW_SIZES] & 7);
  d.nr = int((d.w[DW_SIZES] >> 4) & 7);
  d.modu = int((d.w[DW_SIZES] >> 8) & 3);
  d.k = int((d.w[DW_SIZES] >> 16) & 31);
  d.flags = int(d.w[DW_FLAGS] & 0xF);
  d.g = int(d.w[DW_GROUP] & 0x1FFF);
  d.count = int(d.w[DW_COUNT] & 0xFFFFF);
  d.scale = int(d.w[DW_LLR] & 0xFFFF);
  d.clip = int((d.w[DW_LLR] >> 16) & 0x7F);
  const uint64_t hi = d.w[DW_BASE_HI];
  d.h_base = d.w[DW_H_BASE] | ((hi & 0xFF) << 32);
  d.y_base = d.w[DW_Y_BASE] | (((hi >> 8) & 0xFF) << 32);
  d.llr_base = d.w[DW_LLR_BASE] | (((hi >> 16) & 0xFF) << 32);
  d.h_stride = d.w[DW_H_STRIDE];
  d.y_stride = d.w[DW_Y_STRIDE];
  d.tag = int(d.w[DW_JOB_TAG] & 0xFFFF);
  d.col_order = g_m.col_order ? int(d.w[DW_RSVD_PREPROC] & kPreprocColOrder) : 0;
  return d;
}

// The validation rules of the chapter "Descriptors and rings".
bool valid(const Desc& d) {
  if (d.nt < 1 || d.nt > VTM_NT_MAX) return false;
  if (d.nr < d.nt || d.nr > VTM_NR_MAX) return false;
  if (d.modu > g_m.mod_max) return false;
  if (d.k == 0 || d.k > g_m.k_max) return false;
  if (d.g == 0 || d.g > kGMax) return false;
  if (d.count == 0) return false;
  if (d.clip == 0) return false;
  if ((d.h_base & 3) || (d.y_base & 3) || (d.h_stride & 3) || (d.y_stride & 3)) return false;
  if (d.w[DW_RSVD_APRIORI] || d.w[DW_RSVD_15]) return false;
  // Word 13: zero as built; with the column ordering, bit 0 is COL_ORDER and the rest zero.
  const uint32_t preproc_legal = g_m.col_order ? kPreprocColOrder : 0u;
  if (d.w[DW_RSVD_PREPROC] & ~preproc_legal) return false;
  return true;
}

void exp_set(uint64_t a, int v, int flag) {
  g_m.exp[am(a)] = Exp{am(a), v, flag};
  g_m.exp_flat_valid = false;
}

void exp_dc_range(uint64_t a, uint64_t n) {
  for (uint64_t i = 0; i < n; ++i) exp_set(a + i, 0, VTM_SYS_EXP_DC);
}

uint64_t llr_bytes(const Desc& d) { return uint64_t(d.count) * uint64_t(d.nt) * mbits(d.modu); }

// Input fetches of the job in issue order, tile by tile: per tile the H (TILE_H tiles only),
// then the tile's y run or each of its y vectors.
void build_inputs(Job& j) {
  const Desc& d = j.d;
  uint64_t h = d.h_base;
  uint64_t y = d.y_base;
  int v = 0;
  j.ins.reserve(size_t(d.count / VTM_Y_PER_TILE + 1) * 2);
  while (v < d.count) {
    const int n = (d.count - v) < d.g ? (d.count - v) : d.g;
    for (int t0 = 0; t0 < n; t0 += VTM_Y_PER_TILE) {
      const int nv = (n - t0) < VTM_Y_PER_TILE ? (n - t0) : VTM_Y_PER_TILE;
      if (t0 == 0) j.ins.push_back(Region{am(h), d.nr * d.nt * 4});
      if (d.y_stride == uint32_t(d.nr * 4)) {
        j.ins.push_back(Region{am(y), nv * d.nr * 4});
        y += uint64_t(nv) * d.y_stride;
      } else {
        for (int t = 0; t < nv; ++t) {
          j.ins.push_back(Region{am(y), d.nr * 4});
          y += d.y_stride;
        }
      }
    }
    h += d.h_stride;
    v += n;
  }
}

int g_model_errors = 0;

// y vector at address a (nr samples) as model ints.
void read_y(uint64_t a, int nr, int* yv) {
  for (int i = 0; i < nr; ++i) {
    const uint32_t s = rd32(a + 4 * uint64_t(i));
    yv[2 * i] = sext16(s);
    yv[2 * i + 1] = sext16(s >> 16);
  }
}

// LLRs of every vector of the job, tile by tile.
void compute_llrs(Job& j, int llr_inv) {
  const Desc& d = j.d;
  const int m = mbits(d.modu);
  j.llr.assign(size_t(d.count), std::vector<int>());
  j.vec_r.assign(size_t(d.count), std::vector<int>());
  j.vec_z.assign(size_t(d.count), std::vector<int>());
  j.vec_surv.assign(size_t(d.count), std::vector<int>());
  j.vec_counts.assign(size_t(d.count), std::vector<int>());
  j.vec_perm.assign(size_t(d.count), std::vector<int>());
  uint64_t h = d.h_base;
  uint64_t y = d.y_base;
  int v = 0;
  while (v < d.count) {
    const int n = (d.count - v) < d.g ? (d.count - v) : d.g;
    int hv[VTM_NR_MAX * VTM_NT_MAX * 2];
    for (int i = 0; i < d.nr; ++i)
      for (int c = 0; c < d.nt; ++c) {
        const uint32_t s = rd32(h + 4 * uint64_t(i * d.nt + c));
        hv[2 * (i * d.nt + c)] = sext16(s);
        hv[2 * (i * d.nt + c) + 1] = sext16(s >> 16);
      }
    int r[VTM_NT_MAX * VTM_NT_MAX * 2];
    int rec[VTM_DIRREC_WORDS];
    int perm[VTM_NT_MAX];
    for (int p = 0; p < VTM_NT_MAX; ++p) perm[p] = p;
    for (int t0 = 0; t0 < n; t0 += VTM_Y_PER_TILE) {
      const int nv = (n - t0) < VTM_Y_PER_TILE ? (n - t0) : VTM_Y_PER_TILE;
      int yv[VTM_Y_PER_TILE * VTM_NR_MAX * 2];
      int z[VTM_Y_PER_TILE * VTM_NT_MAX * 2];
      int rt[VTM_NT_MAX * VTM_NT_MAX * 2];
      int rect[VTM_DIRREC_WORDS];
      for (int t = 0; t < nv; ++t) read_y(y + uint64_t(t) * d.y_stride, d.nr, yv + t * d.nr * 2);
      // The same H with this tile's y vectors: R and the record are the group's, z per vector
      // (with the column ordering, those of the group's ordered H; y is not permuted).
      int permt[VTM_NT_MAX];
      if (vtm_model_qr_ord(d.nr, d.nt, d.modu, d.col_order, hv, nv, yv, t0 == 0 ? r : rt, z,
                           t0 == 0 ? rec : rect, t0 == 0 ? perm : permt) != 0) {
        std::fprintf(stderr, "vtm_model_sys: vtm_model_qr_ord refused nr=%d nt=%d modu=%d n=%d\n",
                     d.nr, d.nt, d.modu, nv);
        ++g_model_errors;
      }
      if (t0 > 0) {
        // TILE_Y: the rotation replay of the TILE_H tile's record gives the same z.
        for (int t = 0; t < nv; ++t) {
          int zr[VTM_NT_MAX * 2];
          if (vtm_model_replay(d.nr, d.nt, rec, yv + t * d.nr * 2, zr) != 0) {
            std::fprintf(stderr, "vtm_model_sys: vtm_model_replay refused nr=%d nt=%d\n", d.nr,
                         d.nt);
            ++g_model_errors;
            continue;
          }
          for (int c = 0; c < 2 * d.nt; ++c)
            if (zr[c] != z[t * VTM_NT_MAX * 2 + c]) {
              std::fprintf(stderr,
                           "vtm_model_sys: replay z differs from the QR z (vector %d, entry %d)\n",
                           v + t0 + t, c);
              ++g_model_errors;
              break;
            }
        }
      }
      for (int t = 0; t < nv; ++t) {
        int llr_det[VTM_LLR_PER_VEC_MAX];
        int surv[VTM_SURV_WORDS];
        int counts[2];
        if (vtm_model_detect(d.nt, d.modu, d.k, d.scale, d.clip, llr_inv, r,
                             z + t * VTM_NT_MAX * 2, llr_det, surv, counts) != 0) {
          std::fprintf(stderr, "vtm_model_sys: vtm_model_detect refused nt=%d modu=%d k=%d\n",
                       d.nt, d.modu, d.k);
          ++g_model_errors;
        }
        // Memory order: the bytes of detected layer p (column perm[p] of H) go to the place of
        // layer perm[p] (the identity without the column ordering).
        int llr[VTM_LLR_PER_VEC_MAX];
        for (int p = 0; p < d.nt; ++p)
          for (int b = 0; b < m; ++b) llr[perm[p] * m + b] = llr_det[p * m + b];
        j.llr[size_t(v + t0 + t)].assign(llr, llr + d.nt * m);
        j.vec_r[size_t(v + t0 + t)].assign(r, r + VTM_NT_MAX * VTM_NT_MAX * 2);
        j.vec_z[size_t(v + t0 + t)].assign(z + t * VTM_NT_MAX * 2, z + (t + 1) * VTM_NT_MAX * 2);
        j.vec_surv[size_t(v + t0 + t)].assign(surv, surv + VTM_SURV_WORDS);
        j.vec_counts[size_t(v + t0 + t)].assign(counts, counts + 2);
        j.vec_perm[size_t(v + t0 + t)].assign(perm, perm + VTM_NT_MAX);
      }
      y += uint64_t(nv) * d.y_stride;
    }
    h += d.h_stride;
    v += n;
  }
}

int ring_next(const Ring& r, int i) { return (i + 1 == r.size) ? 0 : i + 1; }

// The ring's later job in its second context may have run partly when a job fails: its LLR
// area is don't-care until it runs again.
void shadow_next(Ring& r, int failing_index) {
  const int nx = ring_next(r, failing_index);
  if (nx == r.prod) return;
  const uint64_t a = r.base + uint64_t(kDescBytes) * uint64_t(nx);
  if (read_fails(a, kDescBytes)) return;
  const Desc d = decode(a);
  if (!valid(d)) return;
  exp_dc_range(d.llr_base, llr_bytes(d));
}

void halt(Ring& r, int code, uint64_t addr, int src, int job) {
  r.state = RING_HALTED;
  r.err_code = code;
  r.err_addr = am(addr);
  r.err_src = src;
  r.err_job = job;
  r.evt_err = VTM_SYS_EVT_YES;
}

void complete(Ring& r, Job& j, int id) {
  j.counted = true;
  r.counted.push_back(id);
  r.done_count += 1;
  r.cons = ring_next(r, r.cons);
}

void run_ring(int ri) {
  Ring& r = g_m.rings[ri];
  while (r.state == RING_RUNNING && r.cons != r.prod) {
    const int id = int(g_m.jobs.size());
    g_m.jobs.emplace_back();
    Job& j = g_m.jobs.back();
    j.ring = ri;
    j.index = r.cons;
    j.desc_addr = am(r.base + uint64_t(kDescBytes) * uint64_t(r.cons));
    // Descriptor read error: the content is not used at all.
    if (read_fails(j.desc_addr, kDescBytes)) {
      j.status = ST_DESC_ERR;
      shadow_next(r, r.cons);
      halt(r, ST_DESC_ERR, j.desc_addr, VTM_SYS_ERRADDR_EXACT, id);
      break;
    }
    j.d = decode(j.desc_addr);
    const Desc& d = j.d;
    if (!valid(d)) {
      j.status = ST_BAD_DESC;
      shadow_next(r, r.cons);
      halt(r, ST_BAD_DESC, j.desc_addr, VTM_SYS_ERRADDR_EXACT, id);
      break;
    }
    j.valid_desc = true;
    build_inputs(j);
    const uint64_t nllr = llr_bytes(d);
    const uint64_t st_addr = j.desc_addr + 4 * DW_STATUS;
    const bool wb = (d.flags & 2) != 0;
    const bool irq = (d.flags & 1) != 0;
    // H and y reads in issue order; the first failing fetch decides the error address.
    int rd_fail = -1;
    for (size_t i = 0; i < j.ins.size(); ++i)
      if (read_fails(j.ins[i].addr, j.ins[i].nbytes)) {
        rd_fail = int(i);
        break;
      }
    if (rd_fail >= 0) {
      j.status = ST_RD_ERR;
    } else if (write_fails(d.llr_base, nllr)) {
      j.status = ST_WR_ERR;
    } else {
      j.status = ST_OK;
    }
    if (j.status == ST_OK) {
      compute_llrs(j, r.llr_inv);
      const int nb = d.nt * mbits(d.modu);
      for (int v = 0; v < d.count; ++v)
        for (int b = 0; b < nb; ++b) {
          const uint64_t a = d.llr_base + uint64_t(v) * uint64_t(nb) + uint64_t(b);
          const int val = j.llr[size_t(v)][size_t(b)] & 0xFF;
          j.exp.push_back(Exp{am(a), val, VTM_SYS_EXP_VALUE});
          exp_set(a, val, VTM_SYS_EXP_VALUE);
          g_m.mem[am(a)] = uint8_t(val);
        }
    } else {
      // Killed part-way: the LLR area is undefined.
      for (uint64_t i = 0; i < nllr; ++i) {
        j.exp.push_back(Exp{am(d.llr_base + i), 0, VTM_SYS_EXP_DC});
        exp_set(d.llr_base + i, 0, VTM_SYS_EXP_DC);
      }
    }
    bool st_fail = false;
    if (wb) {
      st_fail = write_fails(st_addr, 4);
      if (!st_fail) {
        const uint32_t w = (uint32_t(d.tag) << 16) | uint32_t(j.status);
        for (int b = 0; b < 4; ++b) {
          const int val = int((w >> (8 * b)) & 0xFF);
          j.exp.push_back(Exp{am(st_addr + b), val, VTM_SYS_EXP_VALUE});
          exp_set(st_addr + b, val, VTM_SYS_EXP_VALUE);
          g_m.mem[am(st_addr + b)] = uint8_t(val);
        }
      }
    }
    const int failing_index = r.cons;
    complete(r, j, id);
    if (j.status == ST_OK && irq)
      r.evt_done = st_fail && r.evt_done != VTM_SYS_EVT_YES ? VTM_SYS_EVT_EITHER : VTM_SYS_EVT_YES;
    if (j.status == ST_RD_ERR) {
      shadow_next(r, failing_index);
      halt(r, ST_RD_ERR, first_failing_burst(j.ins[size_t(rd_fail)].addr,
                                             j.ins[size_t(rd_fail)].nbytes),
           VTM_SYS_ERRADDR_RD_BURST, id);
      break;
    }
    if (j.status == ST_WR_ERR) {
      shadow_next(r, failing_index);
      halt(r, ST_WR_ERR, d.llr_base, VTM_SYS_ERRADDR_WR_BURST, id);
      break;
    }
    if (st_fail) {
      shadow_next(r, failing_index);
      halt(r, ST_WR_ERR, st_addr, VTM_SYS_ERRADDR_EXACT, id);
      break;
    }
  }
}

bool ring_ok(int ring) { return ring >= 0 && ring < g_m.num_rings; }
bool job_ok(int job) { return job >= 0 && job < int(g_m.jobs.size()); }

}  // namespace

extern "C" {

void vtm_sys_init(int axi_dw, int k_max, int mod_max, int num_rings) {
  g_m = Model();
  g_m.axi_bytes = axi_dw / 8;
  g_m.k_max = k_max;
  g_m.mod_max = mod_max;
  g_m.num_rings = num_rings > VTM_SYS_RINGS ? VTM_SYS_RINGS : num_rings;
  g_model_errors = 0;
}

void vtm_sys_col_order_cfg(int supported) { g_m.col_order = supported != 0; }

void vtm_sys_mem_write8(long long addr, int value) {
  g_m.mem[am(uint64_t(addr))] = uint8_t(value & 0xFF);
}

void vtm_sys_mem_write32(long long addr, int value) {
  for (int b = 0; b < 4; ++b)
    g_m.mem[am(uint64_t(addr) + b)] = uint8_t((uint32_t(value) >> (8 * b)) & 0xFF);
}

int vtm_sys_mem_read8(long long addr) { return rd8(uint64_t(addr)); }

int vtm_sys_err_add(long long base, long long size, int dir, int resp) {
  g_m.wins.push_back(ErrWin{am(uint64_t(base)), uint64_t(size), dir, resp});
  return int(g_m.wins.size()) - 1;
}

void vtm_sys_err_clear(void) { g_m.wins.clear(); }

int vtm_sys_ring_setup(int ring, long long base, int size) {
  if (!ring_ok(ring)) return -1;
  Ring& r = g_m.rings[ring];
  if (r.state == RING_RUNNING || r.state == RING_DRAINING || r.state == RING_ABORTING) return -1;
  if (size < 2 || size > 65535) return -1;
  r.base = am(uint64_t(base)) & ~uint64_t(kDescBytes - 1);
  r.size = size;
  r.prod = 0;
  r.cons = 0;
  return 0;
}

void vtm_sys_ring_enable(int ring, int llr_inv) {
  if (!ring_ok(ring)) return;
  Ring& r = g_m.rings[ring];
  r.llr_inv = llr_inv & 1;
  if (r.size < 2) return;
  if (r.state == RING_IDLE || r.state == RING_STOPPED || r.state == RING_HALTED) {
    r.state = RING_RUNNING;
    run_ring(ring);
  }
}

int vtm_sys_ring_drain(int ring) {
  if (!ring_ok(ring)) return -1;
  Ring& r = g_m.rings[ring];
  if (r.state != RING_RUNNING) return 0;
  if (r.cons != r.prod) return -1;
  r.state = RING_STOPPED;
  return 0;
}

void vtm_sys_ring_prod(int ring, int prod, int llr_inv) {
  if (!ring_ok(ring)) return;
  Ring& r = g_m.rings[ring];
  if (prod < 0 || prod >= r.size) return;
  r.prod = prod;
  r.llr_inv = llr_inv & 1;
  run_ring(ring);
}

void vtm_sys_reset(void) {
  for (Job& j : g_m.jobs) {
    if (j.confirmed) continue;
    for (Exp& e : j.exp) {
      e.flag = VTM_SYS_EXP_DC;
      exp_set(e.addr, 0, VTM_SYS_EXP_DC);
    }
    // A status word the block may have written while the job was in flight.
    if (j.valid_desc && (j.d.flags & 2))
      for (int b = 0; b < 4; ++b) exp_set(j.desc_addr + 4 * DW_STATUS + b, 0, VTM_SYS_EXP_DC);
    if (j.valid_desc) exp_dc_range(j.d.llr_base, llr_bytes(j.d));
    j.confirmed = true;  // nothing more to change for it
  }
  for (int i = 0; i < VTM_SYS_RINGS; ++i) g_m.rings[i] = Ring();
}

void vtm_sys_job_confirm(int job) {
  if (job_ok(job)) g_m.jobs[size_t(job)].confirmed = true;
}

void vtm_sys_ring_get(int ring, int* cons, int* prod, int* state, int* err_code,
                      long long* err_addr, int* err_src, int* err_job, int* done_count) {
  const Ring& r = g_m.rings[ring_ok(ring) ? ring : 0];
  *cons = r.cons;
  *prod = r.prod;
  *state = r.state;
  *err_code = r.err_code;
  *err_addr = (long long)r.err_addr;
  *err_src = r.err_src;
  *err_job = r.err_job;
  *done_count = int(r.done_count);
}

void vtm_sys_ring_evt(int ring, int* job_done, int* job_err) {
  const Ring& r = g_m.rings[ring_ok(ring) ? ring : 0];
  *job_done = r.evt_done;
  *job_err = r.evt_err;
}

void vtm_sys_evt_clear(void) {
  for (Ring& r : g_m.rings) {
    r.evt_done = VTM_SYS_EVT_NO;
    r.evt_err = VTM_SYS_EVT_NO;
  }
}

int vtm_sys_ring_counted(int ring) {
  return ring_ok(ring) ? int(g_m.rings[ring].counted.size()) : 0;
}

int vtm_sys_ring_counted_job(int ring, int k) {
  if (!ring_ok(ring) || k < 0 || k >= int(g_m.rings[ring].counted.size())) return -1;
  return g_m.rings[ring].counted[size_t(k)];
}

int vtm_sys_job_num(void) { return int(g_m.jobs.size()); }

void vtm_sys_job_get(int job, int* ring, int* index, long long* desc_addr, int* status,
                     int* counted, int* nt, int* nr, int* modu, int* k, int* g, int* count) {
  static const Job none;
  const Job& j = job_ok(job) ? g_m.jobs[size_t(job)] : none;
  *ring = j.ring;
  *index = j.index;
  *desc_addr = (long long)j.desc_addr;
  *status = j.status;
  *counted = j.counted ? 1 : 0;
  *nt = j.d.nt;
  *nr = j.d.nr;
  *modu = j.d.modu;
  *k = j.d.k;
  *g = j.d.g;
  *count = j.d.count;
}

int vtm_sys_job_in_num(int job) { return job_ok(job) ? int(g_m.jobs[size_t(job)].ins.size()) : 0; }

void vtm_sys_job_in_get(int job, int i, long long* addr, int* nbytes) {
  *addr = 0;
  *nbytes = 0;
  if (!job_ok(job)) return;
  const Job& j = g_m.jobs[size_t(job)];
  if (i < 0 || i >= int(j.ins.size())) return;
  *addr = (long long)j.ins[size_t(i)].addr;
  *nbytes = j.ins[size_t(i)].nbytes;
}

void vtm_sys_job_llr_area(int job, long long* base, int* nbytes) {
  *base = 0;
  *nbytes = 0;
  if (!job_ok(job) || !g_m.jobs[size_t(job)].valid_desc) return;
  const Job& j = g_m.jobs[size_t(job)];
  *base = (long long)am(j.d.llr_base);
  *nbytes = int(llr_bytes(j.d));
}

int vtm_sys_job_exp_num(int job) { return job_ok(job) ? int(g_m.jobs[size_t(job)].exp.size()) : 0; }

void vtm_sys_job_exp_get(int job, int i, long long* addr, int* value, int* flag) {
  *addr = 0;
  *value = 0;
  *flag = VTM_SYS_EXP_DC;
  if (!job_ok(job)) return;
  const Job& j = g_m.jobs[size_t(job)];
  if (i < 0 || i >= int(j.exp.size())) return;
  *addr = (long long)j.exp[size_t(i)].addr;
  *value = j.exp[size_t(i)].value;
  *flag = j.exp[size_t(i)].flag;
}

int vtm_sys_vec_llr(int job, int vec, int* llr) {
  if (!job_ok(job)) return 0;
  const Job& j = g_m.jobs[size_t(job)];
  if (vec < 0 || vec >= int(j.llr.size())) return 0;
  const std::vector<int>& l = j.llr[size_t(vec)];
  for (size_t b = 0; b < l.size(); ++b) llr[b] = l[b];
  return int(l.size());
}

int vtm_sys_vec_detail(int job, int vec, int* r, int* z, int* surv, int* counts) {
  if (!job_ok(job)) return -1;
  const Job& j = g_m.jobs[size_t(job)];
  if (vec < 0 || vec >= int(j.vec_r.size()) || j.vec_r[size_t(vec)].empty()) return -1;
  for (size_t i = 0; i < j.vec_r[size_t(vec)].size(); ++i) r[i] = j.vec_r[size_t(vec)][i];
  for (size_t i = 0; i < j.vec_z[size_t(vec)].size(); ++i) z[i] = j.vec_z[size_t(vec)][i];
  for (size_t i = 0; i < j.vec_surv[size_t(vec)].size(); ++i)
    surv[i] = j.vec_surv[size_t(vec)][i];
  counts[0] = j.vec_counts[size_t(vec)][0];
  counts[1] = j.vec_counts[size_t(vec)][1];
  return 0;
}

int vtm_sys_vec_perm(int job, int vec, int* perm) {
  if (!job_ok(job)) return -1;
  const Job& j = g_m.jobs[size_t(job)];
  if (vec < 0 || vec >= int(j.vec_perm.size()) || j.vec_perm[size_t(vec)].empty()) return -1;
  for (size_t i = 0; i < j.vec_perm[size_t(vec)].size(); ++i) perm[i] = j.vec_perm[size_t(vec)][i];
  return 0;
}

int vtm_sys_exp_num(void) {
  if (!g_m.exp_flat_valid) {
    g_m.exp_flat.clear();
    g_m.exp_flat.reserve(g_m.exp.size());
    for (const auto& kv : g_m.exp) g_m.exp_flat.push_back(kv.second);
    g_m.exp_flat_valid = true;
  }
  return int(g_m.exp_flat.size());
}

void vtm_sys_exp_get(int i, long long* addr, int* value, int* flag) {
  if (!g_m.exp_flat_valid) vtm_sys_exp_num();
  if (i < 0 || i >= int(g_m.exp_flat.size())) {
    *addr = 0;
    *value = 0;
    *flag = VTM_SYS_EXP_DC;
    return;
  }
  *addr = (long long)g_m.exp_flat[size_t(i)].addr;
  *value = g_m.exp_flat[size_t(i)].value;
  *flag = g_m.exp_flat[size_t(i)].flag;
}

int vtm_sys_exp_take(long long addr, int* value, int* flag) {
  auto it = g_m.exp.find(am(uint64_t(addr)));
  if (it == g_m.exp.end()) {
    *value = 0;
    *flag = VTM_SYS_EXP_DC;
    return 0;
  }
  *value = it->second.value;
  *flag = it->second.flag;
  g_m.exp.erase(it);
  g_m.exp_flat_valid = false;
  return 1;
}

int vtm_sys_model_errors(void) { return g_model_errors; }

}  // extern "C"
