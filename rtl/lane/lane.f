// Detection lane: packages, the level stage (vtm_kb_*), the discarded-path unit (vtm_dp_*), the
// last-level/LLR unit (vtm_llr_*) and the lane top. The include folder is for vtm_dp_spath.svh
// (included inside vtm_dp_pack and vtm_dp_stage; not a source file of its own).
+incdir+rtl/lane
rtl/lane/vtm_lane_pkg.sv
rtl/lane/vtm_dp_pkg.sv
rtl/lane/vtm_llr_pkg.sv
rtl/lane/vtm_kb_row.sv
rtl/lane/vtm_kb_fc.sv
rtl/lane/vtm_kb_sorter.sv
rtl/lane/vtm_kb_sib.sv
rtl/lane/vtm_kb_nc.sv
rtl/lane/vtm_kb_dpq.sv
rtl/lane/vtm_kb_level.sv
rtl/lane/vtm_dp_zf.sv
rtl/lane/vtm_dp_nbo.sv
rtl/lane/vtm_dp_tag.sv
rtl/lane/vtm_dp_pack.sv
rtl/lane/vtm_dp_stage.sv
rtl/lane/vtm_dp_sort.sv
rtl/lane/vtm_dp_unit.sv
rtl/lane/vtm_llr_bank.sv
rtl/lane/vtm_llr_fill.sv
rtl/lane/vtm_llr_calc.sv
rtl/lane/vtm_llr_unit.sv
rtl/lane/vtm_lane.sv
