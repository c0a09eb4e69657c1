// vtm_model.h: C ABI of the bit-true reference model of the Vantage-MIMO block.
// The same functions serve the SystemVerilog testbenches (DPI-C imports with fixed-size int
// arrays; each Verilator build compiles the model sources it needs: vtm_model_qr.cpp for the QR
// tests, vtm_model_det.cpp for the lane tests, both with vtm_model_sys.cpp for the top-level
// tests) and the NumPy checks (ctypes on build/spec-qr/libvtm_model_qr.so, built by
// make run-model_qr, build/spec-det/libvtm_model_det.so, built by make run-model_det, and
// build/spec-ord/libvtm_model_ord.so, all three parts, built by make run-model_ord).
// vtm_model_qr and vtm_model_replay are in vtm_model_qr.cpp, with the column ordering of the
// next release (vtm_model_col_order, vtm_model_qr_ord); vtm_model_detect is in
// vtm_model_det.cpp, whose header vtm_model_det.h adds vtm_model_detect_raw. The job-level
// transaction model of the top-level tests is vtm_model_sys.h.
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
// z: VTM_Y_PER_TILE*VTM_NT_MAX*2; dirrec: VTM_DIRREC_WORDS. A sample's code is the low 16 bits
// of its int. Returns 0, or -1 when the sizes are illegal (1 <= nt <= nr <= VTM_NR_MAX,
// 0 <= ny <= VTM_Y_PER_TILE) or modu is not 0 .. 3.
int vtm_model_qr(int nr, int nt, int modu, const int* h, int ny, const int* y, int* r, int* z,
                 int* dirrec);

// Rotation replay of one y vector (nr samples) with a direction record of vtm_model_qr.
// z: VTM_NT_MAX*2 ints. Returns 0, or -1 when the sizes are illegal or differ from the nr and nt
// held in the record.
int vtm_model_replay(int nr, int nt, const int* dirrec, const int* y, int* z);

// Column ordering (next release; the QR chapter, section "Column ordering (next release)").
// For one H (as in vtm_model_qr): metric[k] = sum over the rows i < nr of |Re H[i][k]| +
// |Im H[i][k]| of the 16-bit codes (0 .. nr * 65536; 0 for k >= nt), and perm[p] = the column of
// H at position p of the ordered H (ascending metric, equal metrics by ascending column index;
// perm[p] = p for p >= nt). metric: VTM_NT_MAX ints, may be null; perm: VTM_NT_MAX ints.
// Returns 0, or -1 (writing nothing) when the sizes are illegal.
int vtm_model_col_order(int nr, int nt, const int* h, int* metric, int* perm);

// vtm_model_qr with the descriptor's column-ordering bit: col_order 0 is vtm_model_qr exactly and
// perm the identity; col_order 1 gives R, z and the direction record of the ordered H (column p
// is column perm[p] of H, perm from vtm_model_col_order); y is not permuted. perm: VTM_NT_MAX
// ints, may be null. Returns as vtm_model_qr, and -1 when col_order is not 0 or 1.
int vtm_model_qr_ord(int nr, int nt, int modu, int col_order, const int* h, int ny, const int* y,
                     int* r, int* z, int* dirrec, int* perm);

// Soft-output K-Best detection of one vector. r and z as produced by vtm_model_qr (one z vector:
// VTM_NT_MAX*2 ints). llr: VTM_LLR_PER_VEC_MAX ints (first nt*m used, memory order);
// surv: VTM_SURV_WORDS ints (final survivor list, layout in the specification);
// counts: [0] discarded paths used, [1] relaxed-rule fills. Returns 0; -1 when nt, modu or k is
// out of range (k 1 .. VTM_K_LIMIT), scale is not 0 .. 65535, clip is not 1 .. 127, r or z is
// null, or a used R or z entry is outside -32768 .. 32767; -2 when the model finds one of the
// facts of the specification violated (never expected; it prints the cause to stderr).
int vtm_model_detect(int nt, int modu, int k, int scale, int clip, int llr_inv, const int* r,
                     const int* z, int* llr, int* surv, int* counts);

#ifdef __cplusplus
}
#endif

#endif  // VTM_MODEL_H
