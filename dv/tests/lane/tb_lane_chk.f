// Bound checkers of the lane for the lane unit testbench, after dv/common/common_chk.f (which
// holds vtm_hs_chk and the checkers of the rtl/common cells): the lane top, every level stage,
// every insertion sorter and NC loop (the level stages' and the LLR unit's), every level stage's DP
// store, the DP unit and the last-level/LLR unit.
dv/checkers/vtm_lane_chk.sv
dv/checkers/vtm_kb_level_chk.sv
dv/checkers/vtm_kb_sorter_chk.sv
dv/checkers/vtm_kb_nc_chk.sv
dv/checkers/vtm_kb_dpq_chk.sv
dv/checkers/vtm_lane_bind.sv
dv/checkers/vtm_kb_level_bind.sv
dv/checkers/vtm_kb_sorter_bind.sv
dv/checkers/vtm_kb_nc_bind.sv
dv/checkers/vtm_kb_dpq_bind.sv
-f dv/checkers/lane_dp_llr_chk.f
