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
``make syn-unit UNIT=<module> SYN_UNIT_HIER=1``
   The same with the flow's hierarchical synthesis: the flow's cell report
   (``reports/asap7/<module>/base/synth_stat.txt``) then gives the cells of each submodule above
   the platform's keep size (1,000 NAND2 equivalents). Logic is not optimised across a kept
   boundary, so the cell count is higher and the slack lower than in the flat run; it is used
   for the breakdown only.
``make synth``
   The macro-cell top ``vtm_top_macro``, bottom up (see "make synth, bottom up" under Flow
   settings): the large units synthesized once each, the rest of the top with those units as
   black boxes, the netlists joined into one netlist of the whole block; then static timing of
   that netlist at both corners with ``syn/vtm.sdc``, including the bounded clock domain crossing,
   and the cells under each unit instance. Fails on a negative setup slack (at the top or inside
   a unit timed by a model), an unbounded or failing crossing path, a unit instance whose
   parameters differ from those its unit was synthesized with, or a black box without a
   netlist. Two halves: ``make synth-units`` (front end, parameters, unit syntheses) and ``make
   synth-link`` (timing models, joined netlist, database, timing); ``make synth`` runs both.
   Build folder ``build/syn/macro`` (units in ``build/syn/macro/units/<unit>``, timing models
   in ``build/syn/macro/abstract``).
``make pnr``
   The test-chip top ``vtm_top_testchip`` through the whole stock flow (synthesis, floorplan,
   placement, clock tree, routing, finish), then timing at both corners with the extracted
   parasitics and propagated clocks; fails on a negative setup or hold slack at either corner, an
   unrouted net, or a violation left by the detailed router. It takes hours and runs outside the
   per-landing CI. Build folder ``build/syn/testchip``.

``make pnr-unit UNIT=<module>``
   One unit of the test chip laid out alone, with the parameters that ``vtm_top_testchip`` gives
   its instance: the test chip's front end with the unit as a black box gives them (the same
   step as in ``make synth``), then the whole stock flow (synthesis, floorplan with macro
   placement, power grid, placement, clock tree, global and detailed routing, finish) with
   ``syn/config/pnr_unit.mk`` and ``syn/unit.sdc``, then timing at both corners with the
   extracted parasitics and propagated clocks. It prints the cells, the worst setup and hold
   path and the failing endpoints with their total negative slack at each corner, the unrouted
   nets, the detailed router's violations, the core area and the utilisation, and fails on a
   negative setup or hold slack at either corner, an unrouted net or a router violation, as
   ``make pnr`` does, and when a line it reads is missing or does not parse. Three calls of the
   flow: synthesis; floorplan, placement and clock tree; routing and finish. Options:
   ``PNR_UNIT_UTIL`` sets the core utilisation (default 40%); ``PNR_UNIT_RESUME=1`` keeps the
   folder of an interrupted run, and the flow's own make redoes only the steps whose results
   are missing or older than their inputs (a step cut off mid-way runs again from its start);
   ``PNR_UNIT_STOP=cts`` stops after the clock tree and times ``4_cts.odb`` with propagated
   clocks and parasitics estimated from the placement (``timing_cts.rpt``; fails on a negative
   setup or hold slack at either corner), an estimate for a unit whose routing has not run;
   ``PNR_UNIT_SYN_LOCK`` and ``PNR_UNIT_ROUTE_LOCK`` name a lock file that synthesis, and
   routing with finish, run under (``flock``), for a shared machine. Build folder
   ``build/syn/pnr-unit/<module>``. See "Layout of units" under Results.

``make pnr-unit-selftest UNIT=<module>``
   After ``make pnr-unit``: ``syn/check_timing_selftest.sh`` makes a passing baseline from
   copies of the unit's routed report and metrics (negative slacks set to +1.0 ps, failure
   counts to 0) and checks that ``syn/check_timing.sh`` passes it and fails each of 16 broken
   copies (a missing or unparsed line of each kind it reads, a negative setup or hold slack, an
   unrouted net, router violations, a crossing section without both clocks). Folder
   ``build/syn/pnr-unit/<module>/selftest``.

``make synth-cdc-selftest``
   The crossing check of the timing report on a small test design, ``vtm_cdc_st_top``
   (``syn/selftest``: the block's two reset synchronisers and APB crossing with a one-register
   stand-in for the register file, under the block's port names; ``syn/config/cdc_selftest.mk``,
   constraints ``syn/vtm.sdc``). The design as it is, synthesized and timed before placement, must
   pass ``syn/check_timing.sh``; three copies, each with one planted unsynchronised path
   (``syn/cdc_selftest.sh``: a core-clock flop read into the APB read-data register, an APB-clock
   register read into a core-clock flop, and the sending side's acknowledge synchroniser read into
   the payload capture register, where a bounded path ends too), must fail it on an unbounded
   crossing path in the planted direction; and the design after its clock tree, timed with
   recovery and removal checks, must pass with ``syn/vtm.sdc`` and fail with a copy of it less
   ``test_mode_i``'s exception. Folder ``build/syn/cdc-selftest``, one subfolder per case.

``make syn-qr``, ``make syn-lane-level``, ``make syn-lane-llr``
   One unit each with a flow configuration of its own (``syn/qr/``, ``syn/lane/``): the QR
   engine, one lane level stage (``vtm_kb_level``, ST = 6, K_MAX = 16, 256-QAM) and the lane's
   last-level/LLR unit. Synthesis, then static timing of the netlist at both corners before
   placement. Build folders ``build/rtl-qr/syn``, ``build/rtl-lane/syn``,
   ``build/rtl-lane-dp/syn``. Their results are on the units' pages
   (:doc:`units/vtm_qr_engine`, :doc:`units/lane`, :doc:`units/lane_dp_llr`).

Every target starts from an empty build folder (``make pnr-unit`` too, unless
``PNR_UNIT_RESUME=1``) and fails when a tool is missing, the flow or the
timing script exits non-zero, or a section of the timing report is missing or does not parse.
(``make syn-qr`` empties only its timing report, and fails when that report is incomplete.)

Flow settings
-------------

``syn/config/`` holds one flow configuration per target (``unit.mk``, ``macro.mk``,
``testchip.mk``) and the settings they share (``common.mk``): the slang front end, Yosys
synthesis without ABC's restructuring of arithmetic (``SYNTH_ARGS = -noabc``, empty
``ADDER_MAP_FILE``), the corners WC and BC, the RAM macros, and the flow's memory check at the
platform's default of 4,096 bits (``SYNTH_MEMORY_MAX_BITS``, set in ``common.mk`` so that no
other setting raises it; the flow refuses an inferred memory above it). Every RAM of the block
goes through the RAM wrappers, which map arrays over 4,096 bits to macros, so an inferred memory
above the limit can only be an array written outside them, which the check stops; what Yosys
still infers as a memory is a small array mapped to flops (flop FIFOs and pipeline queues). In
``make synth`` on the present RTL every unit's synthesis passes the check, and the largest
inferred memory of each (the flow's memory report, ``mem.json``) is: ``vtm_lane`` 1,680 bits
(its LLR unit, 2 entries of 840 bits), ``vtm_rz_dist`` 1,270 (5 x 254), the rest of the top 696
(2 x 348), ``vtm_rot_replay`` 608, ``vtm_qr_engine`` 384, ``vtm_wr_dma`` 290, ``vtm_tile_buf``
136, ``vtm_dbg`` 128, ``vtm_job_mgr`` 78.

A unit run (``unit.mk``) reads the block's whole file list ``rtl/vtm.f`` (several units import
other units' packages or instantiate their cells); the front end elaborates only the unit's
hierarchy.

Layout of one unit (``pnr_unit.mk``, ``make pnr-unit``). The test chip as a whole is too large
to route on the project's machines (about 30,000 cells route in an hour, and 60,000 took 18 GB),
so its units are laid out one at a time, each from this one configuration and
``syn/unit.sdc``; a unit that the test chip repeats would be laid out once (its instances must
have the same parameters, or the target stops). The unit's parameters are not copied by hand:
the test chip's front end runs with the units of ``make synth`` and the unit itself as black
boxes, and ``syn/macro_units.py params`` reads the parameters of the unit's instance from it
(``build/syn/pnr-unit/<module>/params/<module>.params``), which the flow gets as
``VERILOG_TOP_PARAMS``. Settings: flat synthesis (as ``make syn-unit``); a square core at 40%
utilisation with a 2 um margin for the pins, the platform's placement density (0.60); the
platform's power grid (M1/M2 rails, M5/M6 stripes), which gives each RAM macro a grid of its
own with a 2 um halo connecting its M4 power pins to the M5 stripes; the flow's macro placer
with the halo of ``common.mk`` (2 um each side); and ``GDS_ALLOW_EMPTY`` widened to the
register-file macros, which like the single-port RAM macros have LEF and Liberty views but no
layout in the platform (the platform's own pattern covers only ``fakeram*``), so that the final
GDS merge accepts them. The timing report after routing
(``syn/vtm_timing.tcl``, stage "routed") reads the flow's extracted parasitics
(``6_final.spef``), propagates the clocks, checks recovery and removal, and counts the failing
setup and hold endpoints at each corner and the unrouted nets; ``syn/check_timing.sh`` reads
the detailed router's violation count from the flow's ``5_2_route.json`` and the core area and
utilisation from its ``6_report.json``.

``make synth`` (``macro.mk``) synthesizes hierarchically (``SYNTH_HIERARCHICAL = 1``,
``SYNTH_MINIMUM_KEEP_SIZE = 10000``): modules above 10,000 NAND2 equivalents keep their
boundaries, ABC maps module-sized netlists instead of the whole block, and the cell report lists
each kept module. Across a kept boundary nothing is optimised (constant inputs and unused outputs
do not propagate into or out of the module): ``vtm_job_mgr`` synthesized with the platform's
default keep size of 1,000 has 66,062 cells and -115.6 ps WC setup slack against 56,846 cells
and +145.3 ps flat (``make syn-unit UNIT=vtm_job_mgr`` with and without ``SYN_UNIT_HIER=1``),
which is why the macro-cell top keeps only modules above 10,000.

make synth, bottom up. One Yosys process for the whole macro-cell top did not finish (three runs,
see Results): the slang front end makes one module per instance, so the four lanes and the two
QR engines and replays were each optimised and mapped again, one after the other. ``make synth``
(``dv/mk/syn.mk``, ``syn/macro_units.py``) therefore:

1. runs the flow's front end on the top with the units of ``SYN_MACRO_UNITS`` as black boxes
   (the flow's ``SYNTH_BLACKBOXES``: ``vtm_lane``, ``vtm_qr_engine``, ``vtm_rot_replay``,
   ``vtm_rz_dist``, ``vtm_dbg``, ``vtm_job_mgr``, ``vtm_tile_buf``, ``vtm_wr_dma``), and reads
   from its result the parameters that each unit's module header declares, at each instance
   (the same at every instance of a unit, or the target stops);
2. synthesizes each of those units once, alone, with those parameters (``unit.mk``, the flow's
   ``VERILOG_TOP_PARAMS``), hierarchically with the keep size of 10,000, and the rest of the
   top (``macro.mk``) with the units as black boxes; ``SYN_MACRO_PAR`` (default 4) of these runs
   at a time, the longest first;
3. joins the netlists into the top's ``1_2_yosys.v``: each black-box instance must carry the
   parameters its unit was synthesized with (its parameter list is then dropped), every black box
   must have a netlist, no module may be defined twice;
4. makes the flow's database from that netlist (OpenROAD flattens it when it reads it) and runs
   the timing report on it, with the cells and macros under each unit instance.

The units of ``SYN_MACRO_ABSTRACT`` (the lane) do not enter that netlist: a lane has about 1.6
million cells, and the database of the block took 5 GB for 1.5 million cells, so four lanes
would not fit the machine's 23 GB. Each such unit is timed alone instead (``syn/vtm_etm.tcl``
in OpenSTA, its netlist with its clock at each corner: the worst register-to-register setup
and hold paths and the count of failing setup endpoints, which ``make synth`` checks), and
OpenSTA's ``write_timing_model`` writes a Liberty model of its ports per corner (setup and hold
of each input against the clock, clock to output, port to port), which the top's database uses
with a LEF abstract of the unit's pins (``syn/macro_units.py lef``; size and pin shapes are
placeholders, the database is not placed). The paths between a lane and the rest of the block
are timed with the model; a path inside a lane by the lane's own report.

Each unit is mapped once and its netlist stands for every instance of it: the instances of one
unit have the same parameters, so the front end would make the same module for each, and the
kept boundaries are the units' own (every one of these units is above the keep size, so the
single-process run would have kept them too). What this does not do: optimise across a unit's
boundary (neither does the single-process hierarchical run) or size an instance for its own load
(no synthesis run does before placement).

RAM wrappers: in the flow, ``syn/ram/vtm_ram_1p.sv`` and ``syn/ram/vtm_ram_1r1w_wm.sv`` replace
the behavioural wrappers of ``rtl/common``; ``vtm_ram_1r1w`` (``vtm_ram_1r1w_wm`` with MASKED = 0
and its mask tied high) is read as it is. An array of up to 4,096 bits stays in flops; a larger one
becomes columns of the platform's macros: 1R1W arrays use the register-file macros
(fakeregfile_32x46, _64x64, _128x64), single-port arrays the single-port RAM macros
(fakeram7_256x32, fakeram7_2048x39). A 1R1W array deeper than 128 words (the debug trace,
2,048 entries) is split by depth into banks of fakeregfile_128x64: the address bits above the
low seven enable one bank for a write or a read, and the bank of the last read, registered with
it, selects that bank's read data (one cycle read as before; the 16:1 bank multiplexer follows
the macros' clock-to-output delay). ``syn/ram`` also holds a simulation model of each macro, so
that a netlist with macros simulates.
``vtm_ram_1p``: a read's data is on rdata_o one cycle after the request and stays there until
the next read.

Constraints
-----------

``syn/vtm.sdc`` (top level): the two clocks; input and output delays of 30% of the clock period
on every port, relative to the port's clock (APB ports to the APB clock, AXI, interrupt and
test-mode ports to the core clock); a false path from the two reset ports, which reach only the
asynchronous clear of their reset synchronisers (whose outputs reset the block and stay timed);
and the clock domain crossing below, with the one exception of ``test_mode_i``'s path into the
APB domain. ``syn/unit.sdc`` (one unit): the core clock on ``clk_i``
and delays of 30% of the period on every other port, the reset included, with no exception. A
unit with the APB clock port (``vtm_apb_cdc``) is timed there on its core-clock side only: its
APB-clock flops have no clock, so its crossing is timed at the top level and by ``make
synth-cdc-selftest``, not by a unit run.

Clock domain crossing. The only logic between the two clocks is ``vtm_apb_cdc``: two toggle
handshakes (``vtm_cdc_handshake``), the request from the APB clock to the core clock (address,
write flag, write data, strobes) and the response back (read data, error). In each, the sender
loads its payload register and flips its request toggle on the same edge and holds the payload
until the acknowledge returns; the toggle passes a two-flop synchroniser (``vtm_sync_2ff``); the
receiver captures the payload on the edge after the toggle has left the synchroniser, and on that
edge flips the acknowledge toggle, which returns through a second synchroniser. The crossing
paths are the two toggles into their first synchroniser flop and the payload register into the
capture register, in each handshake; each is a flop-to-flop wire (the capture register's load
enable in front of its data pin).

These paths are bounded at one core clock period (2.000 ns) of data-path delay, with no hold
check. No other path between the clocks is declared false but ``test_mode_i``'s (below): every
other path between them is timed at the clocks' edge relationship and fails the timing report
(none exists in the design). The reason for the bound: the capture
edge comes at least two receiving-clock periods after the launch edge, so a payload that arrives
within one core period has settled a full period before it, whatever the sampling uncertainty of
the first synchroniser flop, and the toggles arrive within the receiving cycle they were sent in,
which gives the handshake the latency that :doc:`units/vtm_apb_cdc` states. Hold needs no check:
the payload changes only after the acknowledge has passed two flops of the sending clock, long
after the capture. The first-to-second synchroniser flop path stays timed in its own domain.

How it is written. The installed OpenSTA (sta 3.1.0 in OpenROAD 26Q2) has no ``set_max_delay
-datapath_only``: its ``help set_max_delay`` lists ``-rise``, ``-fall``, ``-ignore_clock_latency``,
``-reset_path``, ``-probe``, ``-comment`` and the from/through/to lists. The constraint is
therefore ``set_max_delay 2000 -ignore_clock_latency`` (data-path delay from the launching
register's clock pin, no clock latency on either side) from the launching to the capturing
crossing registers of each crossing path (three pairs per handshake: request toggle to its
first synchroniser flop, payload register to capture register, acknowledge toggle to its first
synchroniser flop), with ``set_false_path -hold`` on the same paths. The registers are found by
instance name (``*u_req_cdc*src_data_q*`` and so on; the SDC stops with an error when a pattern
matches nothing). The clocks are not declared asynchronous clock groups: in OpenSTA, clock
groups and a false path between the two clocks take precedence over ``set_max_delay``, and with
``set_clock_groups -asynchronous`` no crossing path is timed at all (checked on a two-flop test
netlist and on ``vtm_apb_cdc``'s netlist: ``report_checks`` finds no path), while
``-allow_paths`` times every crossing path at the clocks' edge relationship. Without clock
groups, a path between the clocks that is not bounded is timed at that edge relationship (2 ns
or less between these clocks) and reported, not hidden.

``test_mode_i`` (a core-clock input, held at 0 in operation and at 1 in scan test,
:doc:`integration`, "Test mode") selects the bypass of both reset synchronisers. Through the APB
reset synchroniser's bypass multiplexer it reaches the asynchronous set and clear pins of the
APB-clock flops: a recovery and removal check at the APB clock of an input timed to the core
clock, which the report checks from the clock tree on. The input does not change in operation,
so it has no edge to check against the APB clock, and this path is false: ``set_false_path -from
test_mode_i`` to the asynchronous pins of the APB-clock registers (``all_registers -async_pins
-clock apb_clk``; the SDC stops when there are none). A path from ``test_mode_i`` to an APB-clock
data pin would stay timed, and its paths in the core domain (reset multiplexer, clock-gate
enables) stay timed as a core-clock input's.

``syn/vtm_timing.tcl`` reports the crossing when the design has both clocks. For each direction it
finds the crossing endpoints (every endpoint of the receiving clock that a path from the sending
clock reaches) and, at each of them, every path from the sending clock (each startpoint and each
route; the worst path of an endpoint alone could be a bounded one in front of one that is not);
it writes the number of these paths, how many are not bounded (a line for each, with its start,
end and slack), the number of endpoints, the worst setup path of the crossing at each corner, the
number of hold-checked crossing paths, and ``report_checks`` of the worst path (its required time
is the 2,000 ps bound less the capture flop's setup time) and of every crossing endpoint, in
``timing.log``. ``make synth`` and ``make pnr`` fail when a path between the clocks is not
bounded or fails the bound, when a crossing path has a hold check, or when no crossing path is
found (as with asynchronous clock groups).

``make synth-cdc-selftest`` (the test design of 1,078 cells; under a minute of synthesis and
timing per case): the design as it is passes, 51 paths to 51 endpoints from the APB clock to
the core clock (49 payload bits that the stand-in register reads, the request toggle, the
response's acknowledge toggle) and 35 to 35 back (32 read-data bits and the error bit, the
response toggle, the request's acknowledge toggle), none unbounded, worst WC slack against the
bound 1,849.8 and 1,850.8 ps (a toggle into its first synchroniser flop), no hold-checked
crossing path. Each planted copy fails: a core flop read into ``apb_rdata_q`` gives 32 unbounded
paths from the core clock (slack 1,715.2 ps against the edge relationship: it would meet it,
and fails as not bounded); an APB register read into a core flop gives 1 from the APB clock;
the acknowledge synchroniser read into the payload capture registers gives 49 and 33, at
endpoints that have their bounded path too. After the clock tree, with recovery and removal
checked, the design passes with the same counts, and the copy of the constraints less
``test_mode_i``'s exception fails with 10 unbounded paths, ``test_mode_i`` to the asynchronous
pins of the 10 APB-clock flops that the APB reset synchroniser's output resets. With
``set_clock_groups -asynchronous`` added to a copy of the constraints, the report on the design
stops with "no path from apb_clk to core_clk: the crossing is not timed".

Before placement, reset nets are not buffered, so the timing report of ``make syn-unit`` and
``make synth`` times data pins only (recovery and removal checks are left out); ``make pnr``
and ``make pnr-unit`` time them.

Results
-------

Unit runs
~~~~~~~~~

Measured by ``make syn-unit UNIT=<module>`` for each unit below, default parameters (macro-cell
configuration), at the floorplan, before placement (no wire parasitics). Cells: standard cells
without physical-only cells. Slack: worst setup slack at 2 ns at the slow corner (WC), over all
paths including those to and from ports; depth: cells on that path between its start and end.
Run: the commit the run used; the RTL at each of them but 8b79d2c is that of ``bf3b561`` (the
commits between changed only flow files, none that alters these units' netlists). Rows
marked "earlier" were measured before that RTL (commit not recorded) and were not run again.

=================== ======= ====== ========== ======= ============================================
unit                cells   RAM    WC setup   run     worst WC setup path (logic depth)
                            macros slack (ps)
=================== ======= ====== ========== ======= ============================================
vtm_job_mgr         56,846  0      145.3      130ae03 input regs_jm_ring_cfg_i[4] to ring 6's
                                                      ``u_ring_ctrl.ctx_out_q[20]`` (25)
vtm_wr_dma          15,422  4      849.1      130ae03 input kill_mask_i[13] to
                                                      ``u_align.u_vec_skid`` data register
                                                      (12)
vtm_tile_buf        17,772  0      678.9      ed5ef8a input jm_tb_cmd_i[6] to output
                                                      jm_tb_cmd_ready_o (3)
vtm_rz_dist         123,497 12     598.6      8b79d2c ``u_order_queue`` head register to the
                                                      record-free register
                                                      ``dist_jm_rec_free_o[0]`` (13)
vtm_rot_replay      240,409 0      467.9      efd8cb0 column 1's Re-pass rotation: micro-rotation
                                                      stage 11's mode register to stage 12's
                                                      x register (30)
vtm_dbg             62,256  32     274.9      efd8cb0 trace write pointer ``u_trace.wptr_q[0]`` to
                                                      ``wptr_q[10]`` (8)
vtm_regs            6,693   0      475.0      130ae03 input cdc_regs_req_i[44] to
                                                      ``regs_jm_ring_cfg_o[511]`` (19)
vtm_apb_cdc         747     0      1,279.1    130ae03 ``u_req_cdc`` valid register to output
                                                      cdc_regs_req_valid_o (1)
vtm_rd_dma          9,500   0      849.5      earlier ``u_split.baddr_q[4]`` to output
                                                      jm_rd_fetch_ready_o (9)
vtm_out_reorder     7,925   6      446.8      earlier input lane_rob_valid_i[2] to output
                                                      lane_rob_ready_o[2] (7)
vtm_lane            1.57 M  0      -337.2     59e7eee hierarchical (SYN_UNIT_HIER=1, keep
                                   (internal)         10,000), 1,569,447 cells; floorplan
                                                      and port timing not finished;
                                                      internal paths from ``make
                                                      synth``: ``u_llr/u_calc/ch_q`` to the
                                                      sorter's ``list_q`` (see below)
=================== ======= ====== ========== ======= ============================================

``vtm_lane`` (the whole detection lane, K_MAX = 16, 256-QAM, IN_DEPTH = 2): two flat runs were
stopped by the kernel's out-of-memory killer (5.9 and 7.4 GB, in the technology mapping, while
other builds had used up the machine's memory); the hierarchical run above finished its
synthesis (2 h 14 min, 5.3 GB), and its netlist fails inside at the slow corner (-337.2 ps,
8,334 endpoints, all from one flop) where its parts alone meet 2 ns (``make syn-lane-llr``
+205.6 ps, ``make syn-lane-level`` +144.5 ps at WC). Details in :doc:`units/vtm_lane`, section
"Synthesis of the whole lane".

Slow-corner (WC) setup failed in one unit, ``vtm_rz_dist`` (run on c5834d6): six endpoints, all fed
by the engine field of the tile order input (``jm_dist_order_i``), whose net has a fanout of 27 (123
fF) behind the port's BUFx2 driver before placement buffers it (396.5 ps on the input net alone):
the order selects the engine's 254-bit queue heads in the cycle it arrives, and the order's ready
and two debug outputs are combinational functions of it (port-to-port paths, 800 ps with the port
budgets). Worst endpoints: jm_dist_order_ready_o -78.0 ps, dist_dbg_no_slot_o -68.0 ps,
dist_dbg_no_credit_o -65.9 ps, the record-free register (``dist_jm_rec_free_o[0..2]``) -33.6 to
-17.1 ps. Changed in the RTL since (after this run): the tile order now passes a two-entry
``vtm_fifo`` at the distributor's input, so the engine and kind that select the queue heads come
from flops, the order's ready is the queue's registered ready, and the two debug outputs are
functions of flops (the order is pushed at dispatch and the tile's vectors reach the distributor
only after the QR engine or the rotation replay, so the extra cycle costs no throughput). ``make
syn-unit UNIT=vtm_rz_dist`` on that RTL (8b79d2c, the table's row; 28 minutes, 0.9 GB): 123,497
cells, 12 macros, WC setup +598.6 ps, BC setup +736.8 ps, hold +75.2 ps (WC) and +20.0 ps (BC). The
unit has grown from 3,682 cells to 122,762 (23,810 flops): its QR queues (``vtm_fifo`` of 24 entries
of 254 bits per engine), R-word queues (6 entries of 512 bits per engine) and replay y queues are
flop FIFOs, and its R store uses 12 register-file macros.

Every other unit meets setup at 2 ns at both corners before placement. Hold is reported but not
checked before the clock tree (only ``make pnr`` checks it); the fast-corner hold figures of the
runs above are all positive (lowest: 18.2 ps in ``vtm_wr_dma``, a register to a RAM macro's
write-data pin).

``vtm_dbg`` holds 32 of the RAM macros: the 2,048-entry trace, two RAMs side by side, each split
into 16 banks of fakeregfile_128x64.

``vtm_job_mgr``: 56,846 cells flat (57,477 before its last changes). By submodule, from the
hierarchical run (``make syn-unit UNIT=vtm_job_mgr SYN_UNIT_HIER=1``, run ``ed5ef8a``, 64,232
cells in the flow's report, 66,062 after the floorplan; more than flat because nothing is
optimised across the kept boundaries):

=================================== ====== ======= ====== ========================================
submodule                           count  cells   flops  what it holds
=================================== ====== ======= ====== ========================================
``vtm_tile_gen`` (per ring)         8      20,596  2,928  the loaded descriptor, tile and vector
                                                          counts, H/y/LLR address accumulators
                                                          and their precomputed multiples
``vtm_ring_ctrl`` (per ring)        8      20,372  2,784  ring state machine, the job contexts
                                                          and their vector counts, completion
``vtm_desc_check`` (per ring)       8      13,061  2,648  the one-descriptor buffer, its checks
                                                          and derived values
``vtm_tile_disp``                   1      5,794   342    weighted round-robin dispatch, engine
                                                          choice, issue register
``vtm_jm_rec_alloc``                1      1,042   128    record entries per engine, open group
                                                          per context
``vtm_job_mgr`` itself              1      3,367   533    its own logic and the small submodules
                                                          merged into it: descriptor fetch
                                                          (command and beat registers), status
                                                          arbiter, skid buffers, retire and kill
                                                          registers
=================================== ====== ======= ====== ========================================

Eight rings account for 54,029 of the 64,232 cells (84%); each ring costs about 6,750 cells, of
which the tile generator and the ring controller take about 2,550 each and the descriptor check
about 1,630. The hierarchical run's WC setup slack is -115.6 ps (input regs_jm_ring_cfg_i[430]
to ring 6's ``ctx_out_q[36]``, depth 33) against +145.3 ps flat; only the flat figure is the
unit's result.

Area work (unit runs of this release)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each figure with its make target, macro-cell parameters unless said otherwise; "before" is the
RTL before this release's area work. Cells as in the table above (the flow's synthesis report;
the hierarchical runs count each kept submodule's cells).

============================= =========== ========== ======= =================================
unit                          before      after      budget  after: WC setup, notes
============================= =========== ========== ======= =================================
``vtm_kb_level`` stage 6      136,474     111,723    (lane)  +55.9 ps; peak 0.8 GB, 21 min
``vtm_dp_unit``               406,039     238,846    (lane)  +205.2 ps (RTL one commit before
                                                             the last product recoding)
``vtm_llr_unit``              285,560     239,049    (lane)  +291.6 ps (LLR changes alone: the
                                                             branch before the key-and-slot
                                                             lists); 1 h 29 min, 1.6 GB
``vtm_rz_dist``               123,497,    64,391,    40,000  +265.8 ps
                              12 macros   24 macros
``vtm_rot_replay``            240,409     139,033,   120,000 +425.0 ps; 1 h 3 min, 0.97 GB
                                          4 macros
``vtm_lane`` (whole lane)     1,569,447   not run    500,000 the flat run did not fit the time
============================= =========== ========== ======= =================================

Make targets of the rows:

- ``vtm_kb_level`` stage 6: ``make syn-lane-level SYN_LANE_HIER=1``
- ``vtm_dp_unit``: ``make syn-unit UNIT=vtm_dp_unit SYN_UNIT_HIER=1``
- ``vtm_llr_unit``: ``make syn-unit UNIT=vtm_llr_unit SYN_UNIT_HIER=1``
- ``vtm_rz_dist``: ``make syn-unit UNIT=vtm_rz_dist``
- ``vtm_rot_replay``: ``make syn-unit UNIT=vtm_rot_replay``

Level stage 6 by submodule (after): sorter 34,308 (41,604 before), NC loop 46,236 (36,206),
first-child block 16,567 (25,541), DP store 5,102 (5,102), context queue and the stage's own
logic about 7,200 (22,769 for the queue before), three small FIFOs 1,869. The NC loop grew: its
list is narrower (key and slot, 28 bits per entry instead of 232), but its payload table, the
head register that keeps the table read out of the loop and the 15 parallel reads of DP_l at
the last announcement cost more than the list saved. LLR unit by submodule (after): sorter
39,518, the two NC loops 35,154 and 35,083, LLR calculation 39,864, first-child block 24,391,
fill 19,630, banks 8,657 and 8,889, survivor queue 9,295, tag queue 5,987. DP unit by
submodule: :doc:`units/lane_dp_llr`. Rotation replay: :doc:`units/vtm_rot_replay`.

Second area pass
~~~~~~~~~~~~~~~~

The same kind of runs on the RTL of the second pass (each unit's page gives the submodules and
what was run); "before" is the RTL of ``dc8b713`` measured with the same target, unless said.

============================= =========== ========== ======= =================================
unit                          before      after      budget  after: WC setup, notes
============================= =========== ========== ======= =================================
``vtm_kb_level`` stage 6      111,723     79,499     (lane)  +70.6 ps; sorter 34,308 to
                                                             17,759, NC loop 46,236 to 28,821,
                                                             first-child block 16,567 to 17,587
``vtm_dp_unit``               238,846     182,740    (lane)  +63.6 ps; 37 min, 1.27 GB; with
                                                             every queue at its tests' highest
                                                             fill plus one (see below)
``vtm_llr_unit``              not run     238,839    (lane)  +382.1 ps; 30 min, 1.39 GB; before
                                                             the level stage's second pass
``vtm_rot_replay``            139,447,    119,387,   120,000 +374.1 ps (after the floorplan;
                              4 macros    4 macros           118,978 after synthesis); latency
                                                             116 cycles (124 before)
``vtm_tile_buf``              90,007      19,525,    25,000  +84.7 ps; row RAMs with a write
                                          8 macros           mask, one copy per read path
``vtm_rz_dist``               64,391,     35,127,    40,000  +29.8 ps; R of each engine in one
                              24 macros   36 macros          RAM
``vtm_qr_proc3d``             32,613      18,916     (QR)    +462.5 ps; folded: 17
                                                             micro-rotations twice through 9
                                                             stages
``vtm_qr_proc2d`` (S4)        16,663      16,413     (QR)    +472.8 ps
``vtm_qr_proc4d``             not run     60,632     (QR)    +432.5 ps
``vtm_qr_engine``             247,564     not run    130,000 two runs stopped after about 70
                                                             minutes in technology mapping
                                                             on the loaded machine
============================= =========== ========== ======= =================================

Make targets of the rows:

- ``vtm_kb_level`` stage 6: ``make syn-lane-level SYN_LANE_HIER=1``
- ``vtm_dp_unit``: ``make syn-unit UNIT=vtm_dp_unit SYN_UNIT_HIER=1``
- ``vtm_llr_unit``: same target, ``UNIT=vtm_llr_unit``
- ``vtm_rot_replay``: ``make syn-unit UNIT=vtm_rot_replay``
- ``vtm_tile_buf``: ``make syn-unit UNIT=vtm_tile_buf SYN_UNIT_HIER=1``
- ``vtm_rz_dist``: same target, ``UNIT=vtm_rz_dist``
- ``vtm_qr_proc3d``: ``make syn-unit UNIT=vtm_qr_proc3d``
- ``vtm_qr_engine``: ``make syn-qr``; before: ``make synth``, hierarchical

Shared micro-rotation module and RAM wrapper
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replay and the QR engine's processors on one micro-rotation module (``vtm_qr_mrot``) and one
gain compensation (``vtm_qr_csd``), the replay's copies deleted (:doc:`units/vtm_rot_replay`);
"before" is the RTL of ``10d4e32``, "after" that change, both measured with ``make syn-unit
UNIT=<unit>`` on copies of the two trees in the same session:

============================= =========== ========== ======= =================================
unit                          before      after      budget  after: WC setup, notes
============================= =========== ========== ======= =================================
``vtm_rot_replay``            119,387     114,269    120,000 +239.3 ps (+374.1 before); 113,860
                                                             after synthesis
``vtm_qr_proc2d``             16,413      15,713     (QR)    +383.2 ps
``vtm_qr_proc3d``             18,916      19,066     (QR)    +593.4 ps
``vtm_qr_proc4d``             60,632      61,860     (QR)    +432.8 ps; its micro-rotations
                                                             proved equal to the old ones
============================= =========== ========== ======= =================================

``vtm_ram_1r1w`` as ``vtm_ram_1r1w_wm`` with MASKED = 0 (one RAM cell body, two views): ``make
syn-unit UNIT=vtm_tile_buf SYN_UNIT_HIER=1`` and ``UNIT=vtm_rz_dist SYN_UNIT_HIER=1`` give the same
cells, RAM macros and slack before and after (19,525 cells, 8 macros, +84.7 ps; 35,208 cells, 36
macros, +38.9 ps on the RTL of ``10d4e32``, whose ``vtm_fifo_ram`` no longer uses the reset as
data). The whole QR engine was not synthesized alone on the new RTL; ``make synth`` run 6 (below)
has it on the RTL of ``10d4e32``.

The DP unit's figure is of the RTL on which every queue was at the highest fill its lane tests
reached plus one. Two of those queues, the completed pairs and the discarded paths, hold lists
whose length depends on the data, so the integrated RTL gives them their structural depths again
(a vector's whole list, ceil(LIST_MAX / 2) pairs, and K_LIMIT - 1 paths); the DP unit with those
two depths restored was synthesized once more (``make syn-unit UNIT=vtm_dp_unit
SYN_UNIT_HIER=1`` on the integrated RTL: 201,356 cells in the synthesis report, 198,804 after the
floorplan, no RAM macro; WC setup +65.8 ps, from the sorter's ``wsel_q`` into stage 6's
discarded-path queue, depth 43; BC setup +985.4 ps; hold +80.0 ps (WC) and +37.1 ps (BC); 1.4
GB). The vector-count queues keep the measured depths: a shallower one can cost cycles
when several vectors with long lists follow each other, never a result (every queue is in vector
order), and no test drives lists at the bound.

Layout of units (make pnr-unit)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit with the parameters of its instance in ``vtm_top_testchip`` (read from the test chip's
front end by ``make pnr-unit``), ``syn/config/pnr_unit.mk`` and ``syn/unit.sdc`` (2 ns, port
budgets of 30%), on the shared machine (load 15 to 30 on 8 cores, ``JOBS=2``, ``nice -n 10``).
Cells: standard cells without physical-only cells (the timing report's count, clock-tree and
repair buffers included); the flow's synthesis count (``synth_stat.txt``) is given beside it.
"After the clock tree" figures are from ``make pnr-unit UNIT=<module> PNR_UNIT_RESUME=1
PNR_UNIT_STOP=cts``: the clock-tree database (``4_cts.odb``) with propagated clocks and
parasitics estimated from the placement, not from wires; they are estimates, and only the
routed figures (``make pnr-unit UNIT=<module>``: ``6_final.odb`` with the extracted
``6_final.spef``) are the layout's result.

``vtm_job_mgr`` (NUM_RINGS = 2, NUM_QR = 1, K_MAX = 4, 64-QAM (MOD_MAX 2), AXI_DW = 64,
SLOTS = 14, REC_DEPTH = 8, ORDER_DEPTH = 22; RTL and flow files of ``10d4e32``, with the
bandwidth regulation: the token buckets and the tile costs): 18,233 cells after synthesis (3,032
flops, 2,590.0 um2 of cells), no RAM macro; core 6,447.8 um2 (about 80 um square), 40.6% at the
floorplan.

- After global routing (the flow's own report of that step, ``5_1_grt.json``: worst over both
  corners, parasitics from the global routes): setup +422.1 ps, hold +39.9 ps, no failing
  endpoint. Global routing took 18 minutes, 15 of them in the router's pin-access step.
- Routed (``make pnr-unit UNIT=vtm_job_mgr``, one call from an empty folder, 01:48 to 03:44 UTC
  with ``JOBS=2``, ``nice -n 10``, machine loaded: synthesis 2 minutes, floorplan to the clock
  tree 10, routing and finish 103, of which the detailed router 68 in five passes (violations
  4,743, 583, 321, 9, 0), peak 6.5 GB):
  passes. 18,941 cells, no RAM macro; core 6,447.8 um2, utilisation 42.4%; the detailed router
  ended with 0 violations (``route.log``, DRT-0199; the flow's router checks, no separate DRC
  deck was run) and no unrouted net. Timed on ``6_final.odb`` with the extracted parasitics and
  propagated clocks: WC setup +431.3 ps (input ``regs_jm_ring_cmd_i[8]`` to output
  ``jm_dbg_evt_o[127]``, depth 5), WC hold +82.7 ps (ring 1's ``ctx_discard_q[0]`` to itself),
  BC setup +622.3 ps (same path), BC hold +37.4 ps (ring 0's ``ctx_status_q[4]`` to itself); no
  failing setup or hold endpoint at either corner; worst register-to-register setup at WC
  +509.9 ps (ring 0's token bucket, ``u_bw_bucket.int_q[0]`` to ``int_q[1]``, depth 21).
- Routed again on the RTL and flow files of ``0c26799`` (the job manager's RTL as in ``10d4e32``;
  the memory check at the platform's 4,096 bits), ``make pnr-unit UNIT=vtm_job_mgr SYN_CORES=3``
  from an empty folder at ``nice -n 10`` beside a ``.ci/run``, 17:29 to 18:30 UTC (the detailed
  router five passes, 4,743 to 0 violations): passes with the same figures, 18,941 cells, 0
  router violations, no unrouted net, WC setup +431.3 ps, hold +82.7 ps (WC) and +37.4 ps (BC),
  BC setup +622.3 ps.
  ``make pnr-unit-selftest UNIT=vtm_job_mgr`` on this report passes (its 16 broken copies fail).
- The earlier layout of the job manager, on its RTL of ``957e37d`` before the bandwidth
  regulation (flow files of ``5a068d4``), routed and passed with 17,447 cells, core 5,942.1 um2,
  WC setup +337.7 ps (ring 1's ``u_ring_ctrl.head_q`` to ``jm_dbg_evt_o[127]``, depth 12), WC
  hold +81.9 ps, BC setup +616.1 ps, BC hold +36.3 ps, register to register +709.3 ps at WC: the
  regulation added 1,494 cells and made the token bucket's level update the unit's longest
  register-to-register path.

``vtm_dbg`` (NUM_QR = 1, NUM_LANES = 1, NUM_RINGS = 2, K_MAX = 4, AXI_DW = 64, TRACE_DEPTH = 64;
flow files of ``5a068d4``, RTL of ``957e37d``): 55,489 cells after synthesis (9,136 flops, 7,404.3
um2 of cells) and no RAM macro. At the test chip's TRACE_DEPTH of 64 the trace RAM's two halves (64
words of 64 bits and 64 words of 12 bits, a 76-bit entry) are 4,096 and 768 bits, at or below the
RAM wrapper's 4,096-bit limit, so both stay in flops: the test chip's ``vtm_dbg`` has no trace
macro, and its layout does not exercise macro placement, the macro halo or the macro power grids
(the 2,048-entry trace of the macro-cell configuration has 32 macros, see "Unit runs").

- After the clock tree (``make pnr-unit UNIT=vtm_dbg PNR_UNIT_RESUME=1 PNR_UNIT_STOP=cts``,
  passes): 56,345 cells; core 18,466.4 um2 (about 136 um square), utilisation 40.4% at the
  floorplan and 42.1% after the clock tree; clock skew 43.7 ps (setup) and 65.8 ps (hold) in
  the flow's report. WC setup +590.2 ps (the window register ``win_q[0]`` to output
  ``dbg_regs_rsp_o[8]``, depth 4), WC hold +87.1 ps; BC setup +943.8 ps (same path), BC hold
  +40.1 ps (``u_cap.done_q`` to itself, depth 1); no failing setup or hold endpoint at either
  corner; worst register-to-register setup at WC +822.3 ps (the trace queue's
  ``q_valid_q[0]`` to the write register ``w_entry_q[73]``, depth 12).
- On the RTL of ``10d4e32`` (``make pnr-unit UNIT=vtm_dbg``, started at 03:44 UTC after the job
  manager's layout, ``JOBS=2``, machine loaded; stopped at 04:14 in global routing for lack of
  time): 56,802 cells after synthesis (9,379 flops, 7,648.1 um2 of cells), no RAM macro; core
  19,065.5 um2 (about 138 um square), 40.1% at the floorplan and 42.1% after the clock tree (588
  clock buffers); synthesis 3 minutes, floorplan to the clock tree 26. The flow's own report
  after the clock tree (``4_1_cts.json``: worst over both corners, parasitics from the
  placement): setup +529.9 ps, hold +23.7 ps, no failing endpoint. These are estimates: the
  timing script was not run on this ``4_cts.odb``.
- Routed: not run, on either RTL. Setup and hold after routing, the router's violations and the
  final utilisation are therefore not measured; the run can be resumed from its clock tree with
  ``PNR_UNIT_RESUME=1`` (folder ``build/syn/pnr-unit/vtm_dbg``), and by the earlier runs (60,000
  cells took 18 GB) its detailed routing needs more memory than the machine has free beside
  ``make synth``.

``vtm_rz_dist`` (NUM_QR = 1, NUM_LANES = 1, LANE_DEPTH = 2, REC_DEPTH = 8, REORDER_DEPTH = 16;
RTL and flow files of ``dc8b713``; its QR queue's H part is a ``vtm_fifo_ram`` above 4,096 bits):
52,145 cells after synthesis (11,841 flops, 8,478 um2 of cells) and 6 RAM macros
(``fakeregfile_32x46``, the six columns of the H queue's RAM). It is the one unit laid out with
RAM macros: the flow's macro placer (``rtl_macro_placer``, halo 2 um) placed the
6 macros, and the power-grid step inserted one macro grid per macro (``2_4_floorplan_pdn.log``,
seven grids: the core's and six macro grids).

- After the clock tree (``make pnr-unit UNIT=vtm_rz_dist``, stopped during placement, then
  ``make pnr-unit UNIT=vtm_rz_dist PNR_UNIT_RESUME=1 PNR_UNIT_STOP=cts``: about 30 minutes in
  all, the resumed call's peak 1.1 GB, machine loaded; passes): 51,919 cells and 6 macros;
  core 21,439.1 um2
  (about 146 um square), utilisation 40.1 % at the floorplan and 42 % after the clock tree. WC
  setup +478.9 ps (input ``qr_dist_data_i[642]`` to ``qr_dist_ready_o``, depth 5), WC hold
  +81.3 ps; BC setup +645.8 ps, BC hold +35.6 ps (``data_s1_q[702]`` to ``dist_lane_data_o[702]``,
  depth 1); no failing setup or hold endpoint at either corner; worst register-to-register setup
  at WC +664.0 ps (``u_rob_credit.avail_o`` to the R queue's output register, depth 14).
- Routed: not run. About 52,000 cells would take the detailed router well over an hour and, by
  the earlier runs (60,000 cells took 18 GB), more memory than the machine had free beside
  ``make synth``; setup and hold after routing, the router's violations and the final
  utilisation of this unit are not measured. The distributor's RTL changed after ``dc8b713``
  (:doc:`units/vtm_rz_dist`); this layout is of the earlier RTL.

Macro-cell top (make synth)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Runs 1 to 3 synthesized the whole top in one Yosys process (RTL of ``bf3b561``, 14 GB
virtual-memory cap): run 1 stopped at elaboration (no 1R1W macro mapping above 128 words; fixed
by the depth split under Flow settings), run 2 at the flow's memory check (the 5,842-bit flop
FIFO of ``vtm_rz_dist``; limit raised to 16,384 bits, keep size to 10,000), and run 3 was
stopped after 107 minutes of synthesis, still in the second coarse pass (peak 1.78 GB; the
slang front end makes one module per instance, so each lane and engine was optimised again).
``make synth`` was then made bottom up (Flow settings, "make synth, bottom up").

Run 4, bottom up, on the RTL of ``f8dad90`` (the fixes below included), quiet machine apart from
the CI rehearsal, ``SYN_MACRO_PAR`` 4: front end of the top with black boxes and the parameters
1 s; the units' syntheses in parallel, from 13:48 to 14:10 UTC for all but the lane (QR engine
and rotation replay about 20 minutes each, peak 0.7 GB each); the lane's own run in this folder
was stopped in ABC at 15:20 to land in time, and its netlist and cell report were taken from
``make syn-unit UNIT=vtm_lane SYN_UNIT_HIER=1`` with ``SYNTH_MINIMUM_KEEP_SIZE=10000`` in the
environment (``build/syn/unit/vtm_lane``, started 12:58 on ``59e7eee``, Yosys done at about
15:12, peak 5.3 GB): the same flow settings and parameter values, and ``rtl/lane``,
``rtl/pkg``, ``rtl/common``, ``rtl/vtm.f`` and the flow files unchanged between the two commits,
so the same netlist; the folder records this in ``units/vtm_lane/FROM_SYN_UNIT.txt``. Then
``make synth-link`` (15:24 to 15:39): the lane's timing models (OpenSTA, about 6 GB, 5 minutes
per corner), the joined netlist, the database (OpenROAD, 5 GB) and the timing report.

Cells of each unit instance (the top's timing report; the lane from its synthesis report):

=========================== ========= ========== ====== ========================================
unit                        instances cells each macros
=========================== ========= ========== ====== ========================================
``vtm_lane``                4         1,569,447  0      timed by its model at the top
``vtm_rot_replay``          2         262,324    0
``vtm_qr_engine``           2         247,690    0      hierarchical; flat ``make syn-qr``
                                                        276,017 on the earlier RTL
``vtm_rz_dist``             1         122,980    12
``vtm_tile_buf``            2         89,742     0      SLOTS = 12 (the syn-unit row above is
                                                        the default, SLOTS = 2)
``vtm_dbg``                 1         68,482     32
``vtm_job_mgr``             1         55,739     0
``vtm_wr_dma``              1         15,635     4
rest of the top             1         about      6      register file, crossing, read DMA,
                                      23,000            output reorder, reset synchronisers
=========================== ========= ========== ====== ========================================

The block: 1,485,398 standard cells outside the lanes (the timing report's count, which sees
each lane as one block) and 4 x 1,569,447 in the lanes, 7.76 million cells in all, and 54 RAM
macros (the report's 58 blocks less the four lane abstracts). The lanes are 81 % of the cells:
per lane the seven level stages 895,404 cells (about 128,000 each: first-child, next-child,
sorter and the level's registers), the discarded-path unit 379,059, the last-level and LLR unit
285,876, the lane's own logic 9,108 (``units/vtm_lane/reports/asap7/vtm_lane/base/
synth_stat.txt``, hierarchy part).

Timing of the block (the lanes by their timing models), before placement, ideal clocks:

- Slow corner (WC) setup: worst +8.3 ps, from lane 2's ``lane_rob_valid_o`` to lane 1's
  ``lane_rob_ready_i`` (8 cells in the output reorder's arbitration between them, with the
  lanes' modelled clock-to-output and setup); no failing endpoint. Fast corner (BC) setup
  +1,038.6 ps on the same path; no failing endpoint.
- Hold: +47.9 ps (WC) and -1.9 ps (BC), both from ``u_out_reorder.wr_vec_q[0]`` to a RAM
  macro's write-data pin with no cell between; hold is not checked before the clock tree
  (``make pnr`` checks it).
- The APB crossing: 51 endpoints from the APB clock to the core clock and 35 back, all bounded,
  worst slack against the 2,000 ps bound 1,849.8 and 1,850.1 ps (WC), 1,934.0 and 1,933.8 ps
  (BC); no hold-checked crossing path.
- Inside each lane (its netlist alone with its clock, ``abstract/vtm_lane_WC.rpt``): worst
  register-to-register setup -337.2 ps at WC, from the LLR unit's ``u_calc/ch_q`` to its
  sorter's ``list_q``, with 8,334 failing endpoints, all starting at that one flop (the LLR
  calculation's chunk counter, :doc:`known-issues`); +868.2 ps at BC (no failing endpoint).
  This fails ``make synth``. The same LLR unit synthesized flat (``make syn-lane-llr``) met 2 ns
  with +205.6 ps: in the hierarchical netlist the sorter is a kept module, and nothing is
  optimised across its boundary. Not fixed (see :doc:`known-issues`).

Failing path found and fixed in the RTL: the first pass of these steps (run by hand on the RTL
of ``ced925e``'s parent, with the lane as an empty module) failed at WC with -206.7 ps, 32
endpoints, total negative slack -2,632.1 ps, all into S4's 2D processor input registers
(``u_s4/gen_proc2d.u_proc/p0_x_q``, ``p0_y_q``) of both QR engines, from S4's sequencer through
the bank's read port, the stage's operand multiplexers and the coarse rotation's negation (46
cells). S4's 2D processor now has an operand register in front of its input stage
(``ced925e``, :doc:`units/vtm_qr_engine`); in run 4 no QR engine path fails. Two functional
defects found by the new unit tests were fixed in the same RTL (:doc:`testplan`): the ring
controller lost an ABORT written in the cycle in which a drain ended, and a register write of a
ring's SIZE with PSTRB = 0 cleared PROD.

Run 5 of ``make synth``, on the RTL of ``dc8b713`` (the units before this release's second area
pass: the lane of the first attempt, the tile buffer with flop banks, the distributor with flop
R-word queues, the replay of 139,033 cells), from an empty folder, ``SYN_MACRO_PAR=3``, on the
shared machine beside the helpers' syntheses and simulations: 3 h 7 min in all (the lane's own
hierarchical synthesis about 2 h 50 min of it), peak 6.5 GB (the lane's timing models). Cells of
each unit instance (the top's timing report; the lane from its synthesis report):

=========================== ========= ========== ====== ==================================
unit                        instances cells each macros budget (cells)
=========================== ========= ========== ====== ==================================
``vtm_lane``                4         1,230,431  0      500,000
``vtm_qr_engine``           2         247,564    0      130,000
``vtm_rot_replay``          2         152,632    4      120,000
``vtm_tile_buf``            2         89,742     0      25,000
``vtm_dbg``                 1         74,946     32
``vtm_job_mgr``             1         63,893     0
``vtm_rz_dist``             1         63,098     24     40,000
``vtm_wr_dma``              1         15,635     4
rest of the top             1         29,818     10     the block's count less the units
=========================== ========= ========== ====== ==================================

The block: 1,227,266 standard cells outside the lanes and 4 x 1,230,431 in them, 6.15 million
cells in all (budget 3,000,000; run 4: 7.76 million), and 78 RAM macros. The unit figures of the
second pass ("Second area pass": tile buffer 19,525, distributor 35,127, replay 119,387, level
stage 79,499 instead of 111,723, DP unit 201,356) were not in this run; by those figures the block
would be about 5.2 million cells, an estimate, not a measurement.

Timing of run 5, before placement, ideal clocks:

- Inside each lane (``abstract/vtm_lane_WC.rpt``, ``_BC.rpt``): worst register-to-register setup
  +163.6 ps at WC (level stage 7's ``q_fc_q`` into its first-child block's ``s1_q``), +1,122.6 ps
  at BC, no failing endpoint: the LLR unit's registered start, take and hand-over removed the
  -337.2 ps paths of run 4. Hold +79.3 ps (WC), +36.7 ps (BC).
- The top (lanes by their models): fails. 7,174 setup endpoints fail at both corners, worst
  -44,694.6 ps at WC and -17,319.2 ps at BC, all on one net: the core reset (``u_core_rst_sync``'s
  output, and ``test_mode_i`` through its test-mode multiplexer) into the RAM enables of the
  distributor's ``vtm_fifo_ram`` queues and on into their pointers. ``vtm_fifo_ram`` (new in
  this release) uses its reset as a data input (``ram_we = rst_ni & push & ...``, no RAM access
  while in reset); before placement the reset net is not buffered and drives every reset pin of
  the block, so its transition time is tens of nanoseconds and every data path through it fails.
  Not fixed: a guard flop in place of the reset term (set at the first clock edge after reset)
  keeps the ports' behaviour after reset, but a RAM read before the first reset edge of a
  simulation is then possible and ``vtm_ram_1r1w_chk`` stops ``tb_dist_rate`` on it; the RTL was
  left as it is. Setup elsewhere is not visible behind these paths in this run.
- The six clock gates map to the platform's ICG cells; worst clock-gating setup +1,188.6 ps (WC)
  and +1,299.1 ps (BC), from ``test_mode_i``; hold +140.4 ps (WC) and +68.2 ps (BC), from a
  lane gate's hang-over counter.
- The APB crossing: 51 and 35 endpoints, all bounded, worst slack against the bound 1,849.8 and
  1,850.8 ps (WC).
- Hold -1.9 ps at BC into a RAM macro's write-data pin, as in run 4 (not checked before the clock
  tree).

Run 6 of ``make synth``, on the RTL of ``10d4e32`` (the second area pass of every unit, the lane of
the second attempt, and ``vtm_fifo_ram`` without its reset as data), from an empty folder,
``SYN_MACRO_PAR=4``, on the shared machine beside seven helpers' simulations, syntheses and one
layout (load 15 to 30 on 8 cores): about 2 hours in all (the lane's hierarchical synthesis 1 h 36
min of Yosys, peak 2.6 GB). Then run 6b: the tile buffer alone again with its write register and
``make synth-link`` (the other units' netlists of run 6), and run 6c: the same for the
distributor with its send register (the failing paths below). Cells of each unit instance (the
top's timing report; the lane from its synthesis report), run 6c:

=========================== ========= ========== ====== ==================================
unit                        instances cells each macros budget (cells)
=========================== ========= ========== ====== ==================================
``vtm_lane``                4         910,121    0      500,000
``vtm_qr_engine``           2         227,111    0      130,000
``vtm_rot_replay``          2         127,486    4      120,000 (by ``make syn-unit``)
``vtm_tile_buf``            2         19,224     8      25,000
``vtm_dbg``                 1         74,451     32
``vtm_job_mgr``             1         63,979     0
``vtm_rz_dist``             1         33,462     36     40,000
``vtm_wr_dma``              1         15,635     4
rest of the top             1         30,086     10     the block's count less the units
=========================== ========= ========== ====== ==================================

The block: 965,255 standard cells outside the lanes and 4 x 910,121 in them, 4.61 million
cells in all (budget 3,000,000; run 5: 6.15 million, run 4: 7.76 million), and 106 RAM macros. The
lanes are 79 % of it. The replay's row is the hierarchical netlist of ``make synth`` (keep size
10,000); ``make syn-unit UNIT=vtm_rot_replay``, the budget's measure, gives 119,387 on the same
RTL and 114,269 with the shared micro-rotation module, which came after this run, as did the
RAM wrapper's single body and the DP include file (none of them in these figures).

Timing, before placement, ideal clocks, each run:

- Inside each lane (``abstract/vtm_lane_WC.rpt``, ``_BC.rpt``): worst register-to-register setup
  +167.2 ps at WC (level stage 4's ``q_fc_q`` into its first-child block's ``s1_q``), +1,117.9 ps
  at BC, no failing endpoint; hold +79.2 ps (WC), +36.5 ps (BC).
- Run 6, the top: 856 setup endpoints fail at WC (total -378,341.1 ps), worst -1,071.7 ps, from
  the tile buffer's beat register (``u_beat_wr.wr_fill_slot_o``) through the slot and parity
  decode into the write enables and write masks of its row RAMs' macros (``wen_in``,
  ``wmask_in``): each lane's enable bit fanned out to 64 macro pins, unbuffered before
  placement. BC setup +781.2 ps. The reset paths of run 5 are gone. Fixed in the RTL: the tile
  buffer's write register (:doc:`units/vtm_tile_buf`, "Latency").
- Run 6b: 72 setup endpoints fail at WC (total -29,425.7 ps), worst -408.7 ps, all read-address
  pins of the distributor's R RAM macros, from its order queue's head (``u_order_queue``)
  through the source selection (13 cells); BC setup +961.6 ps. The tile buffer's paths are gone
  (its cells 18,448 to 19,224). Fixed in the RTL: the distributor's send register
  (:doc:`units/vtm_rz_dist`, "Latency and throughput").
- Run 6c: passes (``synth: PASSED``). No failing setup endpoint at either corner: worst setup
  +224.2 ps at WC (register to register, inside a QR engine: S3's ``state_q`` to S2's 4D
  processor input register ``pi_x_q``, 34 cells), +1,151.4 ps at BC. The distributor's paths are
  gone (its cells 32,563 to 33,462).
- Hold: -2.0 ps at BC in each run, from the QR engine's output register
  (``u_out/qr_dist_data_o``) into a write-data pin of the distributor's R RAM macro with no cell
  between; +47.7 ps at WC. Hold is not checked before the clock tree; the layout flow's hold
  repair inserts the delay (``vtm_rz_dist`` through the clock tree at the test chip's parameters:
  hold +35.6 ps at BC, "Layout of units").
- The six clock gates map to the platform's ICG cells; worst clock-gating setup +1,175.9 ps (WC)
  and +1,292.7 ps (BC), from ``test_mode_i``; hold +147.3 ps (WC) and +72.1 ps (BC).
- The APB crossing: 51 and 35 endpoints, all bounded, worst slack against the bound 1,849.8 and
  1,850.1 ps (WC), 1,934.0 and 1,933.8 ps (BC).

Run 7 of ``make synth``, on the RTL of ``c64ae1c`` (the RTL of run 6c with the shared
micro-rotation module, the RAM wrapper's single body, the DP include file and the ring start
rule of the register file), from an empty folder, ``SYN_MACRO_PAR=4 SYN_CORES=2``, with the
memory check at the platform's 4,096 bits, beside top-level simulator builds and tests (load 3
to 11 on 8 cores): 1 h 36 min in all (the lane's hierarchical synthesis 1 h 20 min of Yosys, peak
2.7 GB). Every unit's synthesis passes the memory check; the largest inferred memory per unit
(the flow's ``mem_dump.py`` on each unit's ``mem.json``): 1,680 bits in the lane (the LLR unit),
1,270 in the distributor, 696 in the rest of the top, 608 in the replay, 384 in the QR engine,
290 in the write DMA, 136 in the tile buffer, 128 in the debug unit, 78 in the job manager.
``make synth`` passes (its own timing step with the constraints of that commit, which still had
the blanket false paths between the clocks; the figures below are the same with the present
ones). Cells of each unit instance (the top's timing report; the lane from its synthesis report):

=========================== ========= ========== ====== ==================================
unit                        instances cells each macros budget (cells)
=========================== ========= ========== ====== ==================================
``vtm_lane``                4         910,121    0      500,000
``vtm_qr_engine``           2         227,840    0      130,000
``vtm_rot_replay``          2         126,190    4      120,000 (by ``make syn-unit``)
``vtm_tile_buf``            2         18,990     8      25,000
``vtm_dbg``                 1         74,449     32
``vtm_job_mgr``             1         63,979     0
``vtm_rz_dist``             1         33,544     36     40,000
``vtm_wr_dma``              1         15,635     4
rest of the top             1         30,357     10     the block's count less the units
=========================== ========= ========== ====== ==================================

The block: 964,004 standard cells outside the lanes and 4 x 910,121 in them, 4.60 million cells
in all (budget 3,000,000, not met), and 106 RAM macros; the lanes are 79 % of it. Inside each lane
(``abstract/vtm_lane_WC.rpt``, ``_BC.rpt``): worst register-to-register setup +167.2 ps at WC and
+1,117.9 ps at BC, hold +79.2 ps and +36.5 ps, as in run 6.

Timing of the block with the present constraints (each crossing path bounded, ``test_mode_i``'s
exception, no other false path between the clocks): the database of ``make synth`` on the RTL of
``c64ae1c`` (memory check at 4,096 bits, which every unit's synthesis passes; ``make synth``
passes), timed as ``make synth``'s timing step does (``syn/vtm_timing.tcl``, the lanes by their
timing models, ``syn/check_timing.sh``), by hand with the present ``syn/vtm.sdc``: passes.

- 964,004 standard cells outside the lanes and 106 RAM macros.
- WC setup +206.5 ps (QR engine 0's ``u_out/busy_o`` to S2's 4D processor input register
  ``pi_x_q[24]``, 38 cells), BC setup +1,144.2 ps (the same start), no failing setup endpoint at
  either corner. Hold +47.7 ps (WC) and -2.0 ps (BC), into a RAM macro's write-data pin of the
  distributor as in run 6 (not checked before the clock tree).
- The six clock gates: setup +1,188.5 ps (WC) and +1,298.8 ps (BC), from ``test_mode_i``; hold
  +148.0 ps (WC) and +72.4 ps (BC).
- The crossing: 51 paths to 51 endpoints from the APB clock to the core clock and 35 to 35 back,
  every one bounded (the netlist has no other path between the clocks), worst slack against the
  bound 1,849.8 and 1,850.8 ps (WC), 1,934.0 and 1,934.2 ps (BC); no hold-checked crossing path.
  ``test_mode_i`` reaches 10 asynchronous pins of APB-clock flops and no APB-clock data pin
  (OpenSTA's ``get_fanout`` on the same database, by hand).

These top-level figures are of the synthesized netlist as it is (the flow's synthesis maps without
ABC, inserts no buffers and sizes no cell for its load): a net that fans out to many macro pins
is slow here. The units' own figures (``make syn-unit``) are timed after the flow's floorplan
step, whose setup repair resizes and swaps cells on failing paths (``floorplan.tcl``:
unbuffer, size up, swap, threshold-voltage swap; no buffering), and did not show these paths.

Netlist simulation
------------------

``make netlist-qr``, ``make netlist-qr-mod64`` and ``make netlist-lane`` (``dv/mk/netlist.mk``;
:doc:`testplan`, "Netlist simulation") run unit tests on a Yosys netlist of the unit, read with the
layout flow's front end (``syn/flist.sh`` on the unit's file lists, ``read_slang -D SYNTHESIS
--keep-hierarchy --compat=vcs --ignore-assertions`` with the test build's parameters), so that a
construct which ``read_slang`` and Verilator read differently fails a test instead of reaching the
chip. Two netlist levels (``NETLIST_QR_LEVEL``, ``NETLIST_LANE_LEVEL``): ``words`` (the lane's
default), the front end, ``flatten`` and synth's coarse passes (``opt``, ``fsm``, ``wreduce``,
``peepopt``, ``share``, ``memory -nomap``; not ``alumacc``, whose cells ``write_verilog`` cannot
write as expressions), without the mapping to gates; and ``gates`` (the engine's default), ``synth
-flatten -noabc`` to Yosys's generic gates (no ABC: as the flow's ``SYNTH_ARGS``; ABC's
restructuring adds run time on the flat unit and nothing that the front end decides). A ``words``
netlist keeps every decision of the front end (the extension of each operand is explicit in it) but
not Yosys's mapping of arithmetic to gates. ``make netlist-selftest`` shows the known disagreement
on a small module (a bit-select and a part-select of a signed typedef'd vector, widened): its test
passes on the RTL and reports 16 mismatches on the netlist, at both levels.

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
- ``make netlist-qr`` again on the engine after its area changes (rtl/qr as at ``e2b3cd7``,
  before the admission change of ``vtm_qr_global_ctrl``; ``JOBS=3``, load about 14): 199,432
  generic gates, Yosys 522 s; ``tb_qr_directed`` with the build 730 s, the other five tests 5
  to 46 s each: all six pass on the netlist. Again on the engine with the admission change
  (``e658152``, ``JOBS=8``, machine otherwise idle): 199,802 generic gates, Yosys 246 s,
  ``tb_qr_directed`` with the build 539 s, the other five 10 to 47 s: all six pass.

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
