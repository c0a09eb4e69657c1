// Rotation replay unit testbench files, after the design list (rtl/vtm.f or a list of a copy),
// dv/common/common_chk.f and the replay's bound checker.
+incdir+dv/tests/replay
dv/tests/replay/tb_replay_if.sv
dv/tests/replay/tb_replay_pkg.sv
dv/tests/replay/tb_replay.sv
