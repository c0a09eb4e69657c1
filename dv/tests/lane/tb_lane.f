// Lane unit testbench files, after rtl/pkg/pkg.f, rtl/common/common.f, the lane's list
// (rtl/lane/lane.f or a copy's), dv/common/common_chk.f and dv/tests/lane/tb_lane_chk.f.
+incdir+dv/tests/lane
dv/tests/lane/tb_lane_if.sv
dv/tests/lane/tb_lane_pkg.sv
dv/tests/lane/tb_lane_tie_mon.sv
dv/tests/lane/tb_lane_tie_bind.sv
dv/tests/lane/tb_lane_kb_mon.sv
dv/tests/lane/tb_lane_kb_bind.sv
dv/tests/lane/tb_lane.sv
