# Timing constraints of one K-Best level stage synthesized alone (make syn-lane-level).
# Units: the asap7 Liberty files are in picoseconds, so every time below is in ps.
#
# One clock: the core clock at 500 MHz (2.000 ns) on clk_i, ideal (the run stops before clock
# tree synthesis).
set core_period 2000.0
create_clock -name core_clk -period $core_period [get_ports clk_i]

# Port budgets: the stage's ports connect to the neighbouring stages, the discarded-path unit and
# the last-level unit inside the lane. Each side of a boundary gets 30% of the period, so the
# stage keeps 70% (1.400 ns) from an input or to an output. The paths and contexts leave from
# flops; up_ctx_ready_o compares the incoming context's sizes with the stage's; up_kb_ready_o
# passes the FC block's ready chain; dn_ctx_ready_i starts the NC loop (the enable of its list).
set io_delay [expr {$core_period * 0.30}]

# Input drive and output load as for the other units: a BUFx2 drives each input; each output
# drives four BUFx2 inputs (3.898 fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# Every input but the clock, the reset included (at unit level rst_ni comes from the core reset
# synchroniser, de-asserted synchronously), and every output: relative to the core clock.
set_input_delay $io_delay -clock core_clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock core_clk [all_outputs]
