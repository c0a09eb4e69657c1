# Timing constraints of one unit synthesized alone (make syn-unit UNIT=<module>) or laid out
# alone (make pnr-unit UNIT=<module>).
# Units: the asap7 Liberty files are in picoseconds, so every time below is in ps.
#
# One clock: the core clock at 500 MHz (2.000 ns) on the unit's clock port (clk_i unless the
# environment variable VTM_UNIT_CLOCK_PORT names another one). Ideal here: make syn-unit stops
# at the floorplan, before clock tree synthesis; in make pnr-unit the flow propagates the clock
# after its clock tree, and the routed timing report times it propagated. No path is declared
# false. A unit that also has the APB clock port pclk_i (vtm_apb_cdc) is timed on its core-clock
# side only: its APB-clock flops have no clock here, so its clock domain crossing is not timed
# by a unit run; syn/vtm.sdc times it at the top level (make synth, make pnr) and on the
# crossing's test design (make synth-cdc-selftest).
set clk_port clk_i
if {[info exists ::env(VTM_UNIT_CLOCK_PORT)] && $::env(VTM_UNIT_CLOCK_PORT) != ""} {
  set clk_port $::env(VTM_UNIT_CLOCK_PORT)
}
set core_period 2000.0
create_clock -name core_clk -period $core_period [get_ports $clk_port]

# Port budgets: a unit port connects to a neighbouring unit inside the block. Most unit outputs
# are registered, but valid/ready handshakes can pass through a few gates on each side, so each
# side of a unit boundary is given 30% of the period for its part of a path (the same budget as
# the block's external ports), and the unit keeps 70% (1.400 ns) from an input or to an output.
set io_delay [expr {$core_period * 0.30}]

# Input drive and output load as at the top level: a BUFx2 drives each input; each output drives
# four BUFx2 inputs (3.898 fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# Every input but the clock, the reset included, and every output: relative to the core clock.
# At unit level rst_ni is the output of the core reset synchroniser (vtm_rst_sync), de-asserted
# synchronously to the clock, so it is a timed input with no exception; before placement the
# unit timing report times data pins only (reset nets are not buffered yet), after routing it
# checks recovery and removal too.
set_input_delay $io_delay -clock core_clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock core_clk [all_outputs]

# Clock gates (a unit that holds a vtm_clk_gate, such as vtm_cg_ctrl): the flow maps the gate to
# the platform's integrated clock gate cell (syn/cg/vtm_clk_gate.sv, syn/config/common.mk),
# whose Liberty view times its enable against the rising clock edge (clock-gating setup and
# hold, the cell's own arcs). As in syn/vtm.sdc, the setup and hold below add no margin to them
# and apply the same check to a gate that is not an integrated cell.
set_clock_gating_check -setup 0.0 -hold 0.0
