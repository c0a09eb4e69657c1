// Checkers of the lane's netlist simulation (make netlist-lane), in place of
// dv/tests/lane/tb_lane_chk.f: vtm_lane_chk, bound to the lane's ports and to the two points it
// observes inside the lane, which the netlist brings out as ports (dv/netlist/vtm_lane.sv). The
// checkers of the level stages, the DP unit and the LLR unit bind inside the lane, which a flat
// netlist does not have.
dv/checkers/vtm_lane_chk.sv
dv/checkers/vtm_lane_bind.sv
