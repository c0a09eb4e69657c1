// Bound checkers of the DP unit and the last-level/LLR unit; a simulation that uses the units
// adds this list after dv/common/common_chk.f (which holds vtm_hs_chk).
dv/checkers/vtm_dp_unit_chk.sv
dv/checkers/vtm_llr_unit_chk.sv
dv/checkers/vtm_dp_unit_bind.sv
dv/checkers/vtm_llr_unit_bind.sv
