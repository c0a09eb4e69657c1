// Lane unit testbench files, after rtl/pkg/pkg.f, rtl/common/common.f, rtl/lane/lane.f and
// dv/common/common_chk.f.
+incdir+dv/tests/lane
dv/tests/lane/tb_lane_if.sv
dv/tests/lane/tb_lane_pkg.sv
dv/tests/lane/tb_lane.sv
