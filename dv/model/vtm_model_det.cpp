// vtm_model_det.cpp: bit-true reference model of one detection lane (soft-output K-Best with
// relevant discarded paths, last-level 2K-1 expansion and the relaxed LLR rule), written from
// the detection chapter of the specification (spec/detect). Every quantity is an integer as the
// chapter defines it; section names of the chapter are quoted in the comments.
#include "vtm_model_det.h"

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <vector>

namespace {

constexpr int kNtMax = VTM_NT_MAX;
constexpr int kLevelsMax = 2 * kNtMax;
constexpr int kSurvStride = kLevelsMax + 1;
constexpr uint32_t kPedMax = VTM_PED_MAX;
constexpr int kErrSat = (1 << 15) - 1;

// A path: symbols of levels 1 .. l (index level-1) and its PED.
struct Path {
  int sym[kLevelsMax];
  uint32_t ped;
};

// One child during an on-demand expansion: parent rank, SE index, symbol, PED.
struct Child {
  int rank;
  int se;
  int sym;
  uint32_t ped;
};

struct Job {
  int nt;
  int p;  // bits per real dimension
  int m;  // bits per symbol
  int big_m;  // levels per real dimension
  int k;
  int64_t re_r[kNtMax][kNtMax];
  int64_t im_r[kNtMax][kNtMax];
  int64_t diag[kNtMax];  // clamped at 0
  int64_t re_z[kNtMax];
  int64_t im_z[kNtMax];
};

// Minimum-PED table entry.
struct Entry {
  bool filled;
  uint32_t ped;
};

struct Result {
  Entry table[VTM_LLR_PER_VEC_MAX][2];
  std::vector<Path> surv;
  int dp_used;
  int relaxed_fills;
  bool internal_error;
};

// The lists of every level that run() passes through, recorded when a Trace is given: K_l in
// key order (for level 2NT the survivor list), DP_l in key order (levels 2 .. 2NT-1) and the
// last level's expansion in announcement order. Recording changes nothing that run() computes.
struct Trace {
  std::vector<Path> kb[kLevelsMax];
  std::vector<Path> dp[kLevelsMax];
  std::vector<Path> expanded;
};

// Section "Real-valued decomposition and level order".
int layer_of(const Job& job, int level) { return job.nt - 1 - (level - 1) / 2; }
bool is_imag(int level) { return (level & 1) != 0; }

// Symbol of layer j's real (a) or imaginary (b) part in a path of at least that level.
int sym_a(const Job& job, const Path& path, int layer) {
  return path.sym[2 * (job.nt - 1 - layer) + 1];
}
int sym_b(const Job& job, const Path& path, int layer) {
  return path.sym[2 * (job.nt - 1 - layer)];
}

// Interference-cancelled value L of level `level` for a parent path (levels 1 .. level-1).
int64_t cancel(const Job& job, const Path& parent, int level) {
  const int i = layer_of(job, level);
  int64_t acc = is_imag(level) ? job.im_z[i] : job.re_z[i];
  for (int j = i + 1; j < job.nt; ++j) {
    const int64_t a = sym_a(job, parent, j);
    const int64_t b = sym_b(job, parent, j);
    if (is_imag(level)) {
      acc -= job.re_r[i][j] * b + job.im_r[i][j] * a;
    } else {
      acc -= job.re_r[i][j] * a - job.im_r[i][j] * b;
    }
  }
  return acc;
}

// Section "Level arithmetic": slicer.
int slice(int64_t l_val, int64_t d, int big_m) {
  int count = 0;
  for (int k = -(big_m / 2 - 1); k <= big_m / 2 - 1; ++k) {
    if (l_val >= 2 * k * d) ++count;
  }
  return -(big_m - 1) + 2 * count;
}

// PED increment of error e.
uint32_t increment(int64_t e) {
  int64_t u = e < 0 ? -e : e;
  if (u > kErrSat) u = kErrSat;
  return static_cast<uint32_t>((u * u + 512) >> 10);
}

uint32_t ped_add(uint32_t a, uint32_t b) {
  const uint64_t s = static_cast<uint64_t>(a) + b;
  return s > kPedMax ? kPedMax : static_cast<uint32_t>(s);
}

// All M children of one parent at `level`, in SE order. Returns false if the PEDs are not
// monotone (cannot happen per the specification; reported as an internal error).
bool children_se(const Job& job, const Path& parent, int level, int rank,
                 std::vector<Child>* out) {
  const int i = layer_of(job, level);
  const int64_t d = job.diag[i];
  const int64_t l_val = cancel(job, parent, level);
  const int c1 = slice(l_val, d, job.big_m);
  const int dir = (l_val - d * c1) >= 0 ? 1 : -1;
  out->clear();
  for (int n = 0; n < 2 * job.big_m && static_cast<int>(out->size()) < job.big_m; ++n) {
    // Candidates c1, c1+2dir, c1-2dir, c1+4dir, c1-4dir, ...
    int c;
    if (n == 0) {
      c = c1;
    } else {
      const int step = 2 * ((n + 1) / 2);
      c = (n & 1) ? c1 + step * dir : c1 - step * dir;
    }
    if (c < -(job.big_m - 1) || c > job.big_m - 1) continue;
    Child ch;
    ch.rank = rank;
    ch.se = static_cast<int>(out->size());
    ch.sym = c;
    ch.ped = ped_add(parent.ped, increment(l_val - d * c));
    out->push_back(ch);
  }
  if (static_cast<int>(out->size()) != job.big_m) return false;
  for (size_t n = 1; n < out->size(); ++n) {
    if ((*out)[n].ped < (*out)[n - 1].ped) return false;
  }
  return true;
}

// Section "Tie order": (PED, parent rank, SE index).
bool key_less(const Child& x, const Child& y) {
  if (x.ped != y.ped) return x.ped < y.ped;
  if (x.rank != y.rank) return x.rank < y.rank;
  return x.se < y.se;
}

Path extend(const Path& parent, int level, const Child& ch) {
  Path p = parent;
  p.sym[level - 1] = ch.sym;
  p.ped = ch.ped;
  return p;
}

// Section "K-Best selection": on-demand expansion of `parents` at `level` with `count`
// announcements. Fills `announced` in key order and, if `dp` is given, the level's discarded
// paths (next unannounced child of every parent except the parent of the last announcement).
bool expand(const Job& job, const std::vector<Path>& parents, int level, int count,
            std::vector<Path>* announced, std::vector<Path>* dp) {
  const int np = static_cast<int>(parents.size());
  std::vector<std::vector<Child>> kids(np);
  for (int r = 0; r < np; ++r) {
    if (!children_se(job, parents[r], level, r, &kids[r])) return false;
  }
  std::vector<int> pos(np, 0);
  announced->clear();
  int last_parent = -1;
  for (int n = 0; n < count; ++n) {
    int best = -1;
    for (int r = 0; r < np; ++r) {
      if (pos[r] >= job.big_m) continue;
      if (best < 0 || key_less(kids[r][pos[r]], kids[best][pos[best]])) best = r;
    }
    if (best < 0) break;  // every parent exhausted
    announced->push_back(extend(parents[best], level, kids[best][pos[best]]));
    ++pos[best];
    last_parent = best;
  }
  if (dp != nullptr) {
    dp->clear();
    const bool all_kept = np * job.big_m <= count;
    if (!all_kept) {
      std::vector<Child> rest;
      for (int r = 0; r < np; ++r) {
        if (r == last_parent || pos[r] >= job.big_m) continue;
        rest.push_back(kids[r][pos[r]]);
      }
      std::sort(rest.begin(), rest.end(), key_less);
      for (const Child& ch : rest) dp->push_back(extend(parents[ch.rank], level, ch));
    }
  }
  return true;
}

// ZF completion: extend a path by its first child at `level`.
bool zf_complete(const Job& job, Path* path, int level) {
  std::vector<Child> kids;
  if (!children_se(job, *path, level, 0, &kids)) return false;
  *path = extend(*path, level, kids[0]);
  return true;
}

// Section "Constellation and bit mapping": bit c(t) of a real-dimension value.
int gray_bit(int x, int p, int t) {
  if (t == 0) return x < 0 ? 1 : 0;
  int a = x < 0 ? -x : x;
  int c = 0;
  for (int s = 1; s <= t; ++s) {
    const int h = 1 << (p - s);
    c = a > h ? 1 : 0;
    a = a > h ? a - h : h - a;
  }
  return c;
}

// LLR memory byte of bit t of level `level`.
int bit_byte(const Job& job, int level, int t) {
  const int i = layer_of(job, level);
  const int j = is_imag(level) ? 2 * t + 1 : 2 * t;
  return i * job.m + j;
}

bool run(const Job& job, Result* res, Trace* trace = nullptr) {
  const int levels = 2 * job.nt;
  if (trace != nullptr) {
    for (int lv = 0; lv < kLevelsMax; ++lv) {
      trace->kb[lv].clear();
      trace->dp[lv].clear();
    }
    trace->expanded.clear();
  }
  res->dp_used = 0;
  res->relaxed_fills = 0;
  res->internal_error = false;
  for (auto& e : res->table) {
    e[0] = Entry{false, 0};
    e[1] = Entry{false, 0};
  }
  Path root{};
  root.ped = 0;
  std::vector<Path> kbest;
  std::vector<Path> level_dp;
  std::vector<Path> chosen;  // chosen-DP list in DP id order
  // Level 1: the root's children in SE order, the first min(K, M).
  if (!expand(job, {root}, 1, job.k, &kbest, nullptr)) return false;
  if (trace != nullptr) trace->kb[0] = kbest;
  // Levels 2 .. 2NT-1: K-Best and the discarded-path unit.
  for (int level = 2; level <= levels - 1; ++level) {
    std::vector<Path> parents = kbest;
    if (!expand(job, parents, level, job.k, &kbest, &level_dp)) return false;
    if (trace != nullptr) {
      trace->kb[level - 1] = kbest;
      trace->dp[level - 1] = level_dp;
    }
    // 1. ZF completion of the list.
    for (Path& dp : chosen) {
      if (!zf_complete(job, &dp, level)) return false;
    }
    // 2. Bit-occurrence table of levels 1 .. level.
    bool seen[VTM_LLR_PER_VEC_MAX][2] = {};
    auto note = [&](const Path& path) {
      for (int lv = 1; lv <= level; ++lv) {
        for (int t = 0; t < job.p; ++t) {
          seen[bit_byte(job, lv, t)][gray_bit(path.sym[lv - 1], job.p, t)] = true;
        }
      }
    };
    for (const Path& path : kbest) note(path);
    for (const Path& path : chosen) note(path);
    // 3. Tagging in key order.
    for (const Path& cand : level_dp) {
      bool fills = false;
      for (int lv = 1; lv <= level && !fills; ++lv) {
        for (int t = 0; t < job.p; ++t) {
          if (!seen[bit_byte(job, lv, t)][gray_bit(cand.sym[lv - 1], job.p, t)]) fills = true;
        }
      }
      if (fills) {
        note(cand);
        chosen.push_back(cand);
      }
    }
  }
  // Last level.
  const int last = levels;
  // Step 1: ZF paths fill the upper levels' bits by minimum.
  for (const Path& parent : kbest) {
    Path zf = parent;
    if (!zf_complete(job, &zf, last)) return false;
    for (int lv = 1; lv <= last - 1; ++lv) {
      for (int t = 0; t < job.p; ++t) {
        Entry& e = res->table[bit_byte(job, lv, t)][gray_bit(zf.sym[lv - 1], job.p, t)];
        if (!e.filled || zf.ped < e.ped) e = Entry{true, zf.ped};
      }
    }
  }
  // Step 2: on-demand expansion, E = min(2K-1, n*M), fills the last level's bits when empty.
  std::vector<Path> expanded;
  if (!expand(job, kbest, last, 2 * job.k - 1, &expanded, nullptr)) return false;
  for (const Path& path : expanded) {
    for (int t = 0; t < job.p; ++t) {
      Entry& e = res->table[bit_byte(job, last, t)][gray_bit(path.sym[last - 1], job.p, t)];
      if (!e.filled) e = Entry{true, path.ped};
    }
  }
  res->surv.assign(expanded.begin(),
                   expanded.begin() + std::min<size_t>(job.k, expanded.size()));
  if (trace != nullptr) {
    trace->kb[last - 1] = res->surv;
    trace->expanded = expanded;
  }
  // Step 3: relaxed rule with the chosen DPs in (PED, DP id) order.
  std::vector<int> order(chosen.size());
  for (size_t n = 0; n < chosen.size(); ++n) {
    if (!zf_complete(job, &chosen[n], last)) return false;
    order[n] = static_cast<int>(n);
  }
  std::sort(order.begin(), order.end(), [&](int x, int y) {
    if (chosen[x].ped != chosen[y].ped) return chosen[x].ped < chosen[y].ped;
    return x < y;
  });
  for (int id : order) {
    const Path& dp = chosen[id];
    int fills = 0;
    for (int lv = 1; lv <= last; ++lv) {
      for (int t = 0; t < job.p; ++t) {
        Entry& e = res->table[bit_byte(job, lv, t)][gray_bit(dp.sym[lv - 1], job.p, t)];
        if (!e.filled) {
          e = Entry{true, dp.ped};
          ++fills;
        }
      }
    }
    res->relaxed_fills += fills;
    if (fills > 0) ++res->dp_used;
  }
  return true;
}

bool in16(int v) { return v >= -32768 && v <= 32767; }

// Decodes and checks the arguments; false on illegal sizes or codes.
bool make_job(int nt, int modu, int k, const int* r, const int* z, Job* job) {
  if (nt < 1 || nt > kNtMax || modu < 0 || modu > 3 || k < 1 || k > VTM_K_LIMIT) return false;
  if (r == nullptr || z == nullptr) return false;
  job->nt = nt;
  job->p = modu + 1;
  job->m = 2 * job->p;
  job->big_m = 1 << job->p;
  job->k = k;
  for (int i = 0; i < kNtMax; ++i) {
    for (int j = 0; j < kNtMax; ++j) {
      job->re_r[i][j] = 0;
      job->im_r[i][j] = 0;
    }
    job->diag[i] = 0;
    job->re_z[i] = 0;
    job->im_z[i] = 0;
  }
  for (int i = 0; i < nt; ++i) {
    const int dre = r[(i * kNtMax + i) * 2];
    if (!in16(dre)) return false;
    job->diag[i] = dre < 0 ? 0 : dre;
    for (int j = i + 1; j < nt; ++j) {
      const int re = r[(i * kNtMax + j) * 2];
      const int im = r[(i * kNtMax + j) * 2 + 1];
      if (!in16(re) || !in16(im)) return false;
      job->re_r[i][j] = re;
      job->im_r[i][j] = im;
    }
    if (!in16(z[2 * i]) || !in16(z[2 * i + 1])) return false;
    job->re_z[i] = z[2 * i];
    job->im_z[i] = z[2 * i + 1];
  }
  return true;
}

void write_surv(const Job& job, const Result& res, int* surv, int* counts) {
  if (surv != nullptr) {
    for (int w = 0; w < VTM_SURV_WORDS; ++w) surv[w] = 0;
    for (size_t e = 0; e < res.surv.size(); ++e) {
      for (int lv = 1; lv <= 2 * job.nt; ++lv) {
        surv[e * kSurvStride + lv - 1] = res.surv[e].sym[lv - 1];
      }
      surv[e * kSurvStride + kLevelsMax] = static_cast<int>(res.surv[e].ped);
    }
  }
  if (counts != nullptr) {
    counts[0] = res.dp_used;
    counts[1] = res.relaxed_fills;
  }
}

// Writes paths in the layout of vtm_model_detect_levels: VTM_PATH_WORDS ints per path, the
// symbol of level l at word l-1 (0 above the path's level and above 2NT), the PED last.
void write_paths(const std::vector<Path>& paths, int* out) {
  for (size_t e = 0; e < paths.size(); ++e) {
    for (int lv = 0; lv < kLevelsMax; ++lv) out[e * kSurvStride + lv] = paths[e].sym[lv];
    out[e * kSurvStride + kLevelsMax] = static_cast<int>(paths[e].ped);
  }
}

// Runs the model; on an internal inconsistency prints it and returns false.
bool run_checked(const Job& job, Result* res, Trace* trace = nullptr) {
  if (!run(job, res, trace)) {
    std::fprintf(stderr, "vtm_model_det: internal error (SE order not monotone)\n");
    return false;
  }
  return true;
}

}  // namespace

extern "C" int vtm_model_detect_raw(int nt, int modu, int k, const int* r, const int* z,
                                    int* ped0, int* ped1, int* filled, int* surv,
                                    int* counts) {
  Job job;
  if (!make_job(nt, modu, k, r, z, &job)) return -1;
  static thread_local Result res;
  if (!run_checked(job, &res)) return -2;
  for (int b = 0; b < VTM_LLR_PER_VEC_MAX; ++b) {
    const bool used = b < nt * job.m;
    if (ped0 != nullptr) ped0[b] = used ? static_cast<int>(res.table[b][0].ped) : 0;
    if (ped1 != nullptr) ped1[b] = used ? static_cast<int>(res.table[b][1].ped) : 0;
    if (filled != nullptr) {
      filled[b] = used ? ((res.table[b][0].filled ? VTM_FILLED_0 : 0) |
                          (res.table[b][1].filled ? VTM_FILLED_1 : 0))
                       : 0;
    }
  }
  write_surv(job, res, surv, counts);
  return 0;
}

extern "C" int vtm_model_detect(int nt, int modu, int k, int scale, int clip, int llr_inv,
                                const int* r, const int* z, int* llr, int* surv,
                                int* counts) {
  Job job;
  if (!make_job(nt, modu, k, r, z, &job)) return -1;
  if (scale < 0 || scale > 65535 || clip < 1 || clip > 127) return -1;
  static thread_local Result res;
  if (!run_checked(job, &res)) return -2;
  for (int b = 0; b < VTM_LLR_PER_VEC_MAX; ++b) {
    int v = 0;
    if (b < nt * job.m) {
      const Entry& e0 = res.table[b][0];
      const Entry& e1 = res.table[b][1];
      if (e0.filled && e1.filled) {
        const int64_t diff = static_cast<int64_t>(e1.ped) - static_cast<int64_t>(e0.ped);
        const int64_t mag_d = diff < 0 ? -diff : diff;
        int64_t mag = (static_cast<int64_t>(scale) * mag_d + (int64_t{1} << 17)) >> 18;
        if (mag > clip) mag = clip;
        v = diff > 0 ? static_cast<int>(mag) : -static_cast<int>(mag);
      } else if (e0.filled) {
        v = clip;
      } else if (e1.filled) {
        v = -clip;
      } else {
        std::fprintf(stderr, "vtm_model_det: internal error (bit without any hypothesis)\n");
        return -2;
      }
      if (llr_inv != 0) v = -v;
    }
    if (llr != nullptr) llr[b] = v;
  }
  write_surv(job, res, surv, counts);
  return 0;
}

extern "C" int vtm_model_detect_levels(int nt, int modu, int k, const int* r, const int* z,
                                       int* kb, int* kb_cnt, int* dp, int* dp_cnt, int* exp,
                                       int* exp_cnt) {
  Job job;
  if (!make_job(nt, modu, k, r, z, &job)) return -1;
  static thread_local Result res;
  static thread_local Trace trace;
  if (!run_checked(job, &res, &trace)) return -2;
  if (kb != nullptr) {
    for (int w = 0; w < VTM_LEVELS_KB_WORDS; ++w) kb[w] = 0;
  }
  if (dp != nullptr) {
    for (int w = 0; w < VTM_LEVELS_DP_WORDS; ++w) dp[w] = 0;
  }
  if (exp != nullptr) {
    for (int w = 0; w < VTM_LEVELS_EXP_WORDS; ++w) exp[w] = 0;
  }
  for (int lv = 0; lv < kLevelsMax; ++lv) {
    const std::vector<Path>& kl = trace.kb[lv];
    const std::vector<Path>& dl = trace.dp[lv];
    if (kl.size() > static_cast<size_t>(VTM_K_LIMIT) ||
        dl.size() > static_cast<size_t>(VTM_K_LIMIT - 1)) {
      std::fprintf(stderr, "vtm_model_det: internal error (list longer than its bound)\n");
      return -2;
    }
    if (kb != nullptr) write_paths(kl, kb + lv * VTM_K_LIMIT * kSurvStride);
    if (kb_cnt != nullptr) kb_cnt[lv] = static_cast<int>(kl.size());
    if (dp != nullptr) write_paths(dl, dp + lv * (VTM_K_LIMIT - 1) * kSurvStride);
    if (dp_cnt != nullptr) dp_cnt[lv] = static_cast<int>(dl.size());
  }
  if (trace.expanded.size() > static_cast<size_t>(VTM_EXP_MAX)) {
    std::fprintf(stderr, "vtm_model_det: internal error (expansion longer than 2K-1)\n");
    return -2;
  }
  if (exp != nullptr) write_paths(trace.expanded, exp);
  if (exp_cnt != nullptr) *exp_cnt = static_cast<int>(trace.expanded.size());
  return 0;
}
