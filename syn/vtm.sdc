# Timing constraints of the block's top level (vtm_top_macro, vtm_top_testchip, vtm_top).
# Units: the asap7 Liberty files are in picoseconds, so every time below is in ps.
#
# Clocks: the core clock clk_i runs at 500 MHz (2.000 ns), the APB clock pclk_i at 100 MHz
# (10.000 ns). Both are ideal until clock tree synthesis; the flow propagates them after it.
set core_period 2000.0
set apb_period 10000.0
create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name apb_clk -period $apb_period [get_ports pclk_i]

# The two clocks are asynchronous. The only logic between them is vtm_apb_cdc: a toggle
# request/acknowledge handshake whose toggles cross through vtm_sync_2ff (two flops in the
# receiving domain), and whose payload (APB address, write flag and write data one way; read data
# and error the other way) is held stable by the sender from before the toggle until the
# acknowledge returns, so the receiver samples it at least two of its cycles after it settled.
# No path between the domains is therefore timed; every other signal stays in one domain.
set_clock_groups -asynchronous -group [get_clocks core_clk] -group [get_clocks apb_clk]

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
