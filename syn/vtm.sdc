# Timing constraints of the block's top level (vtm_top_macro, vtm_top_testchip, vtm_top).
# Units: the asap7 Liberty files are in picoseconds, so every time below is in ps.
#
# Clocks: the core clock clk_i runs at 500 MHz (2.000 ns), the APB clock pclk_i at 100 MHz
# (10.000 ns). Both are ideal until clock tree synthesis; the flow propagates them after it.
set core_period 2000.0
set apb_period 10000.0
create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name apb_clk -period $apb_period [get_ports pclk_i]

# Port budgets: the block sits in a SoC whose interconnect and interrupt controller register
# these signals on the same clock, so each external path gets 30% of its clock period outside
# the block and the block keeps 70% (1.400 ns core, 7.000 ns APB) for its side.
set io_pct 0.30
set core_io_delay [expr {$core_period * $io_pct}]
set apb_io_delay [expr {$apb_period * $io_pct}]

# Input drive and output load: a BUFx2 drives each input; each output drives the platform's
# synthesis load (four BUFx2 inputs, 3.898 fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]

# APB4 subordinate: pclk_i domain.
set apb_inputs [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set apb_outputs [get_ports {prdata_o* pready_o pslverr_o}]
set_input_delay $apb_io_delay -clock apb_clk $apb_inputs
set_output_delay $apb_io_delay -clock apb_clk $apb_outputs

# AXI4 manager and level interrupts: clk_i domain. test_mode_i is a static DFT input, timed as a
# core-domain input (it feeds the clock-gate enables and the bypass mux of both reset
# synchronisers); no case analysis is set on it, and its one path into the APB domain has the
# exception given with the clock domain crossing below.

# Coarse clock gates. Each QR engine with its rotation replay and each detection lane runs on
# core_clk through a vtm_clk_gate, which the layout flow maps to the platform's integrated clock
# gate cell (syn/cg/vtm_clk_gate.sv): a latch that is transparent while the clock is low and an
# AND. The cell's Liberty view marks it a clock-gating integrated cell, so static timing checks
# its enable pin against the rising clock edge (clock-gating setup and hold) with the cell's own
# arcs; the setup and hold below add no margin to them and apply the same check, at the clock's
# rising edge, to a gate that is not an integrated cell (the behavioural wrapper, should a flow
# read it). The enable is an OR of flops of the core domain (vtm_cg_ctrl), so the check is met
# with most of a cycle to spare. The gated clocks are core_clk itself, passed through the gate:
# the clock propagates through the cell's clock pin to its gated output (ideal before clock tree
# synthesis, propagated after it, as core_clk), so no generated clock is created; a generated
# clock would add nothing (same period and phase) and would make the gated flops a clock of
# their own in the crossing rules below. The gated flops belong to core_clk in every check.
set_clock_gating_check -setup 0.0 -hold 0.0
set core_inputs [get_ports {m_axi_*_i test_mode_i}]
set core_outputs [get_ports {m_axi_*_o irq_*_o}]
set_input_delay $core_io_delay -clock core_clk $core_inputs
set_output_delay $core_io_delay -clock core_clk $core_outputs

# Resets rst_ni (core) and presetn_i (APB): asynchronous, active low. Each reaches only its
# vtm_rst_sync: the asynchronous clear of the synchroniser's two flops, whose de-assertion is
# re-timed to the domain's clock there (every flop of the block is reset by the synchroniser's
# output, whose recovery and removal checks stay timed), and the test-mode bypass mux. The
# input delay places each reset in its domain; the false path says that the raw port's
# assertion and de-assertion are asynchronous to the clock by definition, so no setup, hold,
# recovery or removal check from the port itself is meaningful. In test mode the tester drives
# the reset (with the clocks stopped), which this functional-mode constraint set does not time.
set_input_delay $core_io_delay -clock core_clk [get_ports rst_ni]
set_input_delay $apb_io_delay -clock apb_clk [get_ports presetn_i]
set_false_path -from [get_ports {rst_ni presetn_i}]

# Clock domain crossing. The two clocks are asynchronous. The only logic between them is
# vtm_apb_cdc: two toggle request/acknowledge handshakes (vtm_cdc_handshake), u_req_cdc from the
# APB clock to the core clock (APB address, write flag, write data and strobes) and u_rsp_cdc
# back (read data and error); the only other path between the domains is test_mode_i's into
# the APB reset (below). In each handshake, the sender loads its payload register (src_data_q) and
# flips its request toggle (src_req_q) on the same edge and holds the payload until the
# acknowledge returns; the toggle crosses through vtm_sync_2ff (first flop meta_q); the receiver
# captures the payload (dst_data_q) on the edge after the toggle has left its two synchroniser
# flops, and on that edge flips the acknowledge toggle (dst_ack_q), which crosses back through a
# second vtm_sync_2ff. Crossing paths, three per handshake: request toggle to meta_q of u_req_sync,
# payload register to capture register, acknowledge toggle to meta_q of u_ack_sync. Each is a
# wire from a flop to a flop (the capture register's load enable in front of its data pin).
#
# Bound: each of these paths gets one core clock period (2.000 ns, the faster clock) of data-path
# delay, clock latencies ignored, and no hold check. Reason: the capture edge comes at least two
# receiving-clock periods after the launch edge (the toggle must pass both synchroniser flops),
# so a payload that arrives within one core period is settled a full period before it, whatever
# the sampling uncertainty of the first synchroniser flop; the toggles, bounded alike, arrive
# within the receiving cycle they were sent in, so the handshake takes the latency that the
# design documents give (about three receiving cycles). Hold needs no check: the payload changes
# only after the acknowledge has passed two sending-clock flops, well after the capture. The
# first-to-second synchroniser flop path stays timed in its own domain (a full period for
# metastability to resolve).
#
# OpenSTA (sta 3.1.0 in OpenROAD 26Q2) has no set_max_delay -datapath_only; the closest form is
# set_max_delay -ignore_clock_latency (delay from the launching register's clock pin, no clock
# latency on either side) with set_false_path -hold. set_clock_groups -asynchronous, and a false
# path between the two clocks, take precedence over set_max_delay in OpenSTA (the bounded paths
# would not be timed at all), so the clocks are not grouped and no path between them is declared
# false except test_mode_i's below. Every other path between the clocks is timed at the clocks'
# edge relationship, which says nothing about an unsynchronised path: syn/vtm_timing.tcl
# reports every path between the clocks, and syn/check_timing.sh fails on any that is not
# bounded here, whatever its slack.
set cdc_bound $core_period

# Crossing registers, by their instance names in the netlist (Yosys names a flop after the
# signal it drives: dst_data_q drives the handshake's dst_data_o port, so either name is
# matched; the hierarchy separator is "." or "/" depending on which modules synthesis kept).
proc vtm_cdc_cells { pattern } {
  set cells [get_cells -quiet -hierarchical $pattern]
  if { [llength $cells] == 0 } {
    error "vtm.sdc: no crossing register matches $pattern"
  }
  return $cells
}
# The bound and the hold exception of one crossing path: from the launching to the capturing
# registers of one handshake.
proc vtm_cdc_bound { bound from_pattern to_pattern } {
  set from [vtm_cdc_cells $from_pattern]
  set to [vtm_cdc_cells $to_pattern]
  set_max_delay $bound -ignore_clock_latency -from $from -to $to
  set_false_path -hold -from $from -to $to
}
foreach hs { u_req_cdc u_rsp_cdc } {
  vtm_cdc_bound $cdc_bound *${hs}*src_req_q* *${hs}*u_req_sync*meta_q*
  vtm_cdc_bound $cdc_bound *${hs}*src_data_q* *${hs}*dst_data_*
  vtm_cdc_bound $cdc_bound *${hs}*dst_ack_q* *${hs}*u_ack_sync*meta_q*
}

# test_mode_i into the APB domain. test_mode_i selects the bypass of both reset synchronisers;
# through the APB reset synchroniser's bypass mux it reaches the asynchronous set and clear pins
# of the APB-clock flops, a recovery and removal check at the APB clock from an input timed to
# the core clock (checked from the clock tree on; no other APB-clock pin is in its fan-out). The
# input does not change in operation: it is held at 0 in operation and at 1 in scan test, where
# the tester drives the clocks and resets, so it has no edge to check against the APB clock, and
# the path is false. The exception names the port and the asynchronous pins of the APB-clock
# flops only: a path from test_mode_i to an APB-clock data pin would stay timed (and be
# reported as an unbounded crossing path), and its paths in the core domain stay timed.
set apb_async_pins [all_registers -async_pins -clock apb_clk]
if { [llength $apb_async_pins] == 0 } {
  error "vtm.sdc: no asynchronous pin on an APB-clock register"
}
set_false_path -from [get_ports test_mode_i] -to $apb_async_pins
