// vtm_model_det.h: detection part of the bit-true reference model, beyond vtm_model.h.
// vtm_model_detect (declared in vtm_model.h) is implemented in vtm_model_det.cpp together with
// the functions below: one exposes the minimum-PED table before the LLR step, the other the
// path lists of every level (the detection chapter of the specification, spec/detect, sections
// "K-Best selection", "Discarded-path unit", "Last-level and LLR unit" and "Reference model").
#ifndef VTM_MODEL_DET_H
#define VTM_MODEL_DET_H

#include "vtm_model.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  VTM_PED_MAX = (1 << 20) - 1,  // PED saturation value, unsigned Q10.10
  VTM_FILLED_0 = 1,             // filled[] bit: PED of bit value 0 present
  VTM_FILLED_1 = 2,             // filled[] bit: PED of bit value 1 present
  VTM_LEVELS_MAX = 2 * VTM_NT_MAX,
  VTM_PATH_WORDS = VTM_LEVELS_MAX + 1,  // one path: symbols of levels 1 .. 2 NT_MAX, PED
  VTM_DP_LEVEL_MAX = VTM_K_LIMIT - 1,   // paths of DP_l, at most K-1
  VTM_EXP_MAX = 2 * VTM_K_LIMIT - 1,    // last-level expansion, at most 2K-1 paths
  VTM_LEVELS_KB_WORDS = VTM_LEVELS_MAX * VTM_K_LIMIT * VTM_PATH_WORDS,
  VTM_LEVELS_DP_WORDS = VTM_LEVELS_MAX * VTM_DP_LEVEL_MAX * VTM_PATH_WORDS,
  VTM_LEVELS_EXP_WORDS = VTM_EXP_MAX * VTM_PATH_WORDS
};

// One vector, as vtm_model_detect but without scale, clip and sign: per bit in LLR memory order
// (VTM_LLR_PER_VEC_MAX ints each, first nt*m used, rest 0) the minimum PED with the bit 0
// (ped0) and 1 (ped1) and the filled flags. surv and counts as in vtm_model_detect.
// Returns 0, -1 on illegal sizes or input codes, or -2 when an invariant of the specification
// is found violated (never expected; vtm_model_detect returns -2 likewise).
int vtm_model_detect_raw(int nt, int modu, int k, const int* r, const int* z, int* ped0,
                         int* ped1, int* filled, int* surv, int* counts);

// One vector, as vtm_model_detect, the lists of every level instead of the LLRs. A path is
// VTM_PATH_WORDS ints: word l-1 the symbol of level l (l = 1 .. 2NT; 0 above the path's own
// level and above 2NT), word VTM_LEVELS_MAX its PED (Q10.10).
//   kb     VTM_LEVELS_KB_WORDS ints: K_l of level l = 1 .. 2NT in key order, rank 0 first, at
//          path ((l-1) * VTM_K_LIMIT + rank); for l = 2NT the survivor list (the first
//          min(K, E) paths of the last-level expansion); kb_cnt[l-1] = its length n_l
//          (VTM_LEVELS_MAX ints, 0 for levels above 2NT).
//   dp     VTM_LEVELS_DP_WORDS ints: DP_l of level l = 2 .. 2NT-1 in key order at path
//          ((l-1) * VTM_DP_LEVEL_MAX + index); dp_cnt[l-1] = |DP_l| (VTM_LEVELS_MAX ints; 0 for
//          level 1, level 2NT and above, and wherever every child was kept).
//   exp    VTM_LEVELS_EXP_WORDS ints: the last-level expansion in announcement (key) order,
//          E = min(2K-1, n_(2NT-1) * M) paths; *exp_cnt = E.
// Unused words are 0; any output pointer may be null. Returns 0, -1 on illegal sizes or input
// codes (as vtm_model_detect_raw), -2 when an invariant of the specification is found violated.
int vtm_model_detect_levels(int nt, int modu, int k, const int* r, const int* z, int* kb,
                            int* kb_cnt, int* dp, int* dp_cnt, int* exp, int* exp_cnt);

#ifdef __cplusplus
}
#endif

#endif  // VTM_MODEL_DET_H
