// DPI access to the QR reference model's saturation (dv/model/vtm_model_qr.cpp, sat) for
// tb_qr_pkg_fn. The model file is compiled into this unit so that its internal functions are
// reachable; the build links no other copy of it.
#include "vtm_model_qr.cpp"

extern "C" long long tb_model_sat(long long x, int bits) {
  return static_cast<long long>(sat(static_cast<int64_t>(x), bits));
}
