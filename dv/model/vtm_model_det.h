// vtm_model_det.h: detection part of the bit-true reference model, beyond vtm_model.h.
// vtm_model_detect (declared in vtm_model.h) is implemented in vtm_model_det.cpp together with
// the function below, which exposes the minimum-PED table before the LLR step (the detection
// chapter of the specification, spec/detect, section "Reference model").
#ifndef VTM_MODEL_DET_H
#define VTM_MODEL_DET_H

#include "vtm_model.h"

#ifdef __cplusplus
extern "C" {
#endif

enum {
  VTM_PED_MAX = (1 << 20) - 1,  // PED saturation value, unsigned Q10.10
  VTM_FILLED_0 = 1,             // filled[] bit: PED of bit value 0 present
  VTM_FILLED_1 = 2              // filled[] bit: PED of bit value 1 present
};

// One vector, as vtm_model_detect but without scale, clip and sign: per bit in LLR memory order
// (VTM_LLR_PER_VEC_MAX ints each, first nt*m used, rest 0) the minimum PED with the bit 0
// (ped0) and 1 (ped1) and the filled flags. surv and counts as in vtm_model_detect.
// Returns 0, -1 on illegal sizes or input codes, or -2 when an invariant of the specification
// is found violated (never expected; vtm_model_detect returns -2 likewise).
int vtm_model_detect_raw(int nt, int modu, int k, const int* r, const int* z, int* ped0,
                         int* ped1, int* filled, int* surv, int* counts);

#ifdef __cplusplus
}
#endif

#endif  // VTM_MODEL_DET_H
