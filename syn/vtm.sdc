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

# AXI4 manager and level interrupts: clk_i domain. test_mode_i is a static DFT input; it is
# timed as a core-domain input like any other (it feeds clock-gate enables and the reset
# synchroniser bypass mux), so no case analysis or exception is needed for it.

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
# back (read data and error). In each, the sender loads its payload register (src_data_q) and
# flips its request toggle (src_req_q) on the same edge and holds the payload until the
# acknowledge returns; the toggle crosses through vtm_sync_2ff (first flop meta_q); the receiver
# captures the payload (dst_data_q) on the edge after the toggle has left its two synchroniser
# flops, and on that edge flips the acknowledge toggle (dst_ack_q), which crosses back through a
# second vtm_sync_2ff. Crossing paths: toggle to meta_q (both directions of both handshakes) and
# payload register to capture register. Each is a plain wire from a flop to a flop.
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
# would not be timed at all), so the clocks are not grouped: every other path between them is a
# false path, from each APB-domain startpoint that does not launch a crossing (registers and APB
# input ports) to the core clock, and from the core clock to each APB-domain endpoint that does
# not capture one (registers and APB output ports). The APB domain is small, so these lists are
# short. A crossing path outside the bounded set (none exists in the design) would therefore be
# timed at the clocks' edge relationship, not hidden. syn/vtm_timing.tcl reports the bounded
# paths and checks that every path between the clocks ends at a bounded capture register.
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
# Request handshake, APB clock to core clock.
set cdc_req_launch [concat [vtm_cdc_cells *u_req_cdc*src_req_q*] \
  [vtm_cdc_cells *u_req_cdc*src_data_q*]]
set cdc_req_capture [concat [vtm_cdc_cells *u_req_cdc*u_req_sync*meta_q*] \
  [vtm_cdc_cells *u_req_cdc*dst_data_*]]
set cdc_req_ack_launch [vtm_cdc_cells *u_req_cdc*dst_ack_q*]
set cdc_req_ack_capture [vtm_cdc_cells *u_req_cdc*u_ack_sync*meta_q*]
# Response handshake, core clock to APB clock.
set cdc_rsp_launch [concat [vtm_cdc_cells *u_rsp_cdc*src_req_q*] \
  [vtm_cdc_cells *u_rsp_cdc*src_data_q*]]
set cdc_rsp_capture [concat [vtm_cdc_cells *u_rsp_cdc*u_req_sync*meta_q*] \
  [vtm_cdc_cells *u_rsp_cdc*dst_data_*]]
set cdc_rsp_ack_launch [vtm_cdc_cells *u_rsp_cdc*dst_ack_q*]
set cdc_rsp_ack_capture [vtm_cdc_cells *u_rsp_cdc*u_ack_sync*meta_q*]

# APB clock to core clock: request toggle and payload, response acknowledge.
set cdc_a2c_from [concat $cdc_req_launch $cdc_rsp_ack_launch]
set cdc_a2c_to [concat $cdc_req_capture $cdc_rsp_ack_capture]
# Core clock to APB clock: response toggle and payload, request acknowledge.
set cdc_c2a_from [concat $cdc_rsp_launch $cdc_req_ack_launch]
set cdc_c2a_to [concat $cdc_rsp_capture $cdc_req_ack_capture]

set_max_delay $cdc_bound -ignore_clock_latency -from $cdc_a2c_from -to $cdc_a2c_to
set_max_delay $cdc_bound -ignore_clock_latency -from $cdc_c2a_from -to $cdc_c2a_to
set_false_path -hold -from $cdc_a2c_from -to $cdc_a2c_to
set_false_path -hold -from $cdc_c2a_from -to $cdc_c2a_to

# Every other path between the clocks: false, as asynchronous clock groups would make it.
proc vtm_cdc_minus { cells remove } {
  set drop [dict create]
  foreach c $remove {
    dict set drop [get_full_name $c] 1
  }
  set keep {}
  foreach c $cells {
    if { ![dict exists $drop [get_full_name $c]] } {
      lappend keep $c
    }
  }
  return $keep
}
set apb_regs [all_registers -cells -clock apb_clk]
set cdc_apb_other_start [concat [vtm_cdc_minus $apb_regs $cdc_a2c_from] \
  $apb_inputs]
set cdc_apb_other_end [concat [vtm_cdc_minus $apb_regs $cdc_c2a_to] \
  $apb_outputs]
set_false_path -from $cdc_apb_other_start -to [get_clocks core_clk]
set_false_path -from [get_clocks core_clk] -to $cdc_apb_other_end
