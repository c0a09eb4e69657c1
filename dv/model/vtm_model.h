// vtm_model.h: C ABI of the bit-true reference model of the Vantage-MIMO block.
// The same functions serve the SystemVerilog testbenches (DPI-C imports with fixed-size int
// arrays) and the NumPy checks (ctypes on the shared library build/model/libvtm_model.so).
// Complex numbers are two ints, real then imaginary. Matrices are row-major.
#ifndef VTM_MODEL_H
#define VTM_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

enum {
  VTM_NT_MAX = 4,
  VTM_NR_MAX = 4,
  VTM_Y_PER_TILE = 4,
  VTM_K_LIMIT = 16,
  VTM_MBITS_MAX = 8,
  VTM_LLR_PER_VEC_MAX = VTM_NT_MAX * VTM_MBITS_MAX,
  VTM_DIRREC_WORDS = 64,  // 32-bit words of one direction record, upper bound
  VTM_SURV_WORDS = VTM_K_LIMIT * (2 * VTM_NT_MAX + 1)  // K x (symbols of every level, PED)
};

// QR decomposition of one H (nr x nt, samples in the memory Q-format) together with ny y vectors
// (each nr samples). Outputs R (VTM_NT_MAX x VTM_NT_MAX complex, normalised by the
// constellation constant, zero outside nt x nt), z (VTM_Y_PER_TILE x VTM_NT_MAX complex) and the
// direction record. h: nr*nt*2 ints; y: ny*nr*2 ints; r: VTM_NT_MAX*VTM_NT_MAX*2;
// z: VTM_Y_PER_TILE*VTM_NT_MAX*2; dirrec: VTM_DIRREC_WORDS. Returns 0, or -1 on illegal sizes.
int vtm_model_qr(int nr, int nt, int modu, const int* h, int ny, const int* y, int* r, int* z,
                 int* dirrec);

// Rotation replay of one y vector (nr samples) with a direction record of vtm_model_qr.
// z: VTM_NT_MAX*2 ints. Returns 0, or -1 on illegal sizes.
int vtm_model_replay(int nr, int nt, const int* dirrec, const int* y, int* z);

// Soft-output K-Best detection of one vector. r and z as produced by vtm_model_qr (one z vector:
// VTM_NT_MAX*2 ints). llr: VTM_LLR_PER_VEC_MAX ints (first nt*m used, memory order);
// surv: VTM_SURV_WORDS ints (final survivor list, layout in the specification);
// counts: [0] discarded paths used, [1] relaxed-rule fills. Returns 0, or -1 on illegal sizes.
int vtm_model_detect(int nt, int modu, int k, int scale, int clip, int llr_inv, const int* r,
                     const int* z, int* llr, int* surv, int* counts);

#ifdef __cplusplus
}
#endif

#endif  // VTM_MODEL_H
