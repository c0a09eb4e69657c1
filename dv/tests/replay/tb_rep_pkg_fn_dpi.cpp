// DPI access to the QR reference model's z output conversion (dv/model/vtm_model_qr.cpp,
// z_out: z = sat(rs(w, 5), 16)) for tb_rep_pkg_fn. The model file is compiled into this unit so
// that its internal functions are reachable; the build links no other copy of it.
#include "vtm_model_qr.cpp"

extern "C" int tb_model_z_out(long long w) { return z_out(static_cast<int64_t>(w)); }
