Synthesis and layout
====================

The block is synthesized and laid out with the OpenROAD flow scripts on the asap7 platform, at
the specified clocks: core clock 500 MHz (2.000 ns), APB clock 100 MHz (10.000 ns). This page says
what the flow does, which constraints it uses, and what was measured; each figure names the make
target that measured it.

Make targets
------------

``make syn-unit UNIT=<module>``
   One unit alone with its default parameters (the macro-cell configuration's): synthesis and
   floorplan, then static timing of the floorplan result at the slow (WC: 0.63 V, 100 C) and fast
   (BC: 0.77 V, 25 C) corners with ``syn/unit.sdc`` (2 ns). It prints the cell count, the worst
   setup and hold path of each corner (slack, start, end, logic depth) and the worst
   register-to-register setup path, and fails on a negative setup slack. Build folder
   ``build/syn/unit/<module>``.
``make synth``
   The macro-cell top ``vtm_top_macro``: synthesis, then static timing of the netlist at both
   corners with ``syn/vtm.sdc``; fails on a negative setup slack. Build folder
   ``build/syn/macro``.
``make pnr``
   The test-chip top ``vtm_top_testchip`` through the whole stock flow (synthesis, floorplan,
   placement, clock tree, routing, finish), then timing at both corners with the extracted
   parasitics and propagated clocks; fails on a negative setup or hold slack at either corner, an
   unrouted net, or a violation left by the detailed router. It takes hours and runs outside the
   per-landing CI. Build folder ``build/syn/testchip``.

``make syn-qr``, ``make syn-lane-level``, ``make syn-lane-llr``
   One unit each with a flow configuration of its own (``syn/qr/``, ``syn/lane/``): the QR
   engine, one lane level stage (``vtm_kb_level``, ST = 6, K_MAX = 16, 256-QAM) and the lane's
   last-level/LLR unit. Synthesis, then static timing of the netlist at both corners before
   placement. Build folders ``build/rtl-qr/syn``, ``build/rtl-lane/syn``,
   ``build/rtl-lane-dp/syn``. Their results are on the units' pages
   (:doc:`units/vtm_qr_engine`, :doc:`units/lane`, :doc:`units/lane_dp_llr`).

Every target starts from an empty build folder and fails when a tool is missing, the flow or the
timing script exits non-zero, or a section of the timing report is missing or does not parse.
(``make syn-qr`` empties only its timing report, and fails when that report is incomplete.)

Flow settings
-------------

``syn/config/`` holds one flow configuration per target (``unit.mk``, ``macro.mk``,
``testchip.mk``) and the settings they share (``common.mk``): the slang front end, Yosys
synthesis without ABC's restructuring of arithmetic (``SYNTH_ARGS = -noabc``, empty
``ADDER_MAP_FILE``), the corners WC and BC, and the RAM macros.

RAM wrappers: in the flow, ``syn/ram/vtm_ram_1p.sv`` and ``syn/ram/vtm_ram_1r1w.sv`` replace the
behavioural wrappers of ``rtl/common``. An array of up to 4,096 bits stays in flops; a larger one
becomes columns of the platform's macros: 1R1W arrays use the register-file macros
(fakeregfile_32x46, _64x64, _128x64), single-port arrays the single-port RAM macros
(fakeram7_256x32, fakeram7_2048x39). ``syn/ram`` also holds a simulation model of each macro, so
that a netlist with macros simulates.

Constraints
-----------

``syn/vtm.sdc`` (top level): the two clocks; asynchronous clock groups between them, because the
only logic between the domains is the toggle handshake of ``vtm_apb_cdc``, whose payload is held
stable while the toggles pass their two-flop synchronisers; input and output delays of 30% of the
clock period on every port, relative to the port's clock (APB ports to the APB clock, AXI,
interrupt and test-mode ports to the core clock); and one exception, a false path from the two
reset ports, which reach only the asynchronous clear of their reset synchronisers (whose outputs
reset the block and stay timed). ``syn/unit.sdc`` (one unit): the core clock on ``clk_i`` and
delays of 30% of the period on every other port, the reset included, with no exception.

Before placement, reset nets are not buffered, so the timing report of ``make syn-unit`` and
``make synth`` times data pins only (recovery and removal checks are left out); ``make pnr``
times them.

Results
-------

Measured by ``make syn-unit UNIT=<module>`` for each unit below, default parameters (macro-cell
configuration), at the floorplan, before placement (no wire parasitics). Cells: standard cells
without physical-only cells. Slack: worst setup slack at 2 ns at the slow corner (WC), over all
paths including those to and from ports; depth: cells on that path between its start and end.

=================== ======= ====== ========== ====================================================
unit                cells   RAM    WC setup   worst WC setup path (logic depth)
                            macros slack (ps)
=================== ======= ====== ========== ====================================================
vtm_job_mgr         57,477  0      310.5      input regs_jm_ring_cfg_i[217] to ring 5's
                                              ``u_ring_ctrl.ctx_out_q[19]`` (20)
vtm_rd_dma          9,500   0      849.5      ``u_split.baddr_q[4]`` to output
                                              jm_rd_fetch_ready_o (9)
vtm_wr_dma          16,233  4      914.8      input kill_mask_i[3] to
                                              ``u_align.u_vec_skid.skid_data_q[301]`` (12)
vtm_rz_dist         3,682   0      392.8      input jm_dist_order_engine_i to output
                                              jm_dist_order_ready_o (9)
vtm_out_reorder     7,925   6      446.8      input lane_rob_valid_i[2] to output
                                              lane_rob_ready_o[2] (7)
=================== ======= ====== ========== ====================================================

Every one of these units meets setup at 2 ns at both corners before placement. Hold is reported
but not checked before the clock tree: the one negative figure, -1.9 ps at the fast corner in
vtm_out_reorder (a register to a RAM macro's write-data pin), is the kind of path that the flow's
hold repair after the clock tree fixes, and only ``make pnr`` checks hold. The figures above
were measured before the latest changes of the job manager (``vtm_job_mgr``) and of the write
DMA's burst table (``vtm_wr_burst_tab``); those two units have not been synthesized again since.

``make synth`` and ``make pnr`` have not been run. The detection lane is built now and
``vtm_top_macro`` passes ``verilator --lint-only -Wall lint/verilator.vlt -f rtl/vtm.f -f
rtl/top/top.f``, but neither top is yet a lint or elaboration top of ``make lint`` and
``make elab``.

Netlist simulation
------------------

``make netlist-qr``, ``make netlist-qr-mod64`` and ``make netlist-lane`` (``dv/mk/netlist.mk``;
:doc:`testplan`, "Netlist simulation") run unit tests on a Yosys netlist of the unit, read with
the layout flow's front end (``syn/flist.sh`` on the unit's file lists, ``read_slang -D
SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions`` with the test build's parameters),
so that a construct which ``read_slang`` and Verilator read differently fails a test instead of
reaching the chip. Two netlist levels (``NETLIST_QR_LEVEL``, ``NETLIST_LANE_LEVEL``):
``words`` (the lane's default), the front end, ``flatten`` and synth's coarse passes
(``opt``, ``fsm``, ``wreduce``, ``peepopt``, ``share``, ``memory -nomap``; not ``alumacc``,
whose cells ``write_verilog`` cannot write as expressions), without the mapping to gates; and
``gates`` (the engine's default), ``synth -flatten -noabc`` to Yosys's generic gates (no ABC: as the flow's
``SYNTH_ARGS``; ABC's restructuring adds run time on the flat unit and nothing that the front end
decides). A ``words`` netlist keeps every decision of the front end (the extension of each
operand is explicit in it) but not Yosys's mapping of arithmetic to gates. ``make
netlist-selftest`` shows the known disagreement on a small module (a bit-select and a
part-select of a signed typedef'd vector, widened): its test passes on the RTL and reports 16
mismatches on the netlist, at both levels.

Measured on the shared machine (load about 20 on 8 cores), each run from an empty folder:

- ``make netlist-qr`` (``gates``, MOD_MAX 256-QAM, ``JOBS=4``): 265,933 generic gates, Yosys
  517 s (988 MB); the Verilator build (model written in about 4 minutes, 1.8 GB; 153 C++
  files, 370 MB) and ``tb_qr_directed`` 835 s; the other five tests 6 to 35 s each (about nine
  times the RTL's run time); 1,460 s in all. All six pass on the netlist.
- ``make netlist-qr NETLIST_QR_LEVEL=words``: 18,605 word-level cells, Yosys
  437 s (517 MB); the Verilator build and ``tb_qr_directed`` 512 s; ``tb_qr_random``,
  ``tb_qr_stall``, ``tb_qr_corner``, ``tb_qr_perf``, ``tb_qr_reset`` 4 to 16 s each (about four
  times the RTL's run time); 1,003 s in all. All six pass on the netlist, with the RTL's figures
  (4 x 4 latency 175 cycles). ``make netlist-qr-mod64`` has not been run.
- ``make netlist-lane`` (``words``, test-chip set): 148,272 word-level cells, Yosys 678 s
  (2.1 GB); the lane testbench's build and ``tb_lane_tc_streams`` (192 vectors, every NT x
  constellation x K of the set) 752 s, 1,434 s in all: passes on the netlist (and again after
  the last change of its wrapper: rebuild and run 865 s). The lane's
  ``gates`` netlist has 745,523 generic gates (Yosys 1,559 s); its Verilator build was killed by
  the kernel for lack of memory (5.1 GB resident, the machine full) after 922 s, which is why the
  lane defaults to ``words``. ``-O0``, ``--output-split`` and ``-Os`` were not tried.

Planted bugs, each in a copy of the unit's RTL: the rounding bit of z in the QR output stage
(``conv_z``) written as ``ZW'(w[QR_Z_SHIFT-1])`` instead of through ``unsigned'``, a select of
the signed typedef ``vtm_qr_w_t`` that Verilator zero-extends and ``read_slang`` sign-extends:
``tb_qr_directed`` and ``tb_qr_random`` pass on the RTL of the copy (``make run-<test>`` with
``TB_QR_RTL_F`` at the copy), and ``make netlist-qr NETLIST_QR_LEVEL=words`` on the copy fails
(``tb_qr_directed``: 2,490 z values 2 below the model's, the rounding bit added as -1; the copy
was not run at the ``gates`` level); and in the lane, one of the
first-child block's two candidate distances (``ne`` in ``vtm_kb_fc``) one too large: ``make
netlist-lane`` on the copy fails with 289 scoreboard errors. A Yosys failure and a Yosys run
that writes no netlist fail the netlist script, with no netlist left (``make netlist-selftest``).
