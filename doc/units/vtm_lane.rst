vtm_lane (Detection lane)
=========================

RTL folder: ``rtl/lane``. This page gives the unit's contract.

Function
   One soft-output K-Best detection lane: the level pipeline of 2 * NT_MAX stages, the
   discarded-path unit and the last-level and LLR unit. The algorithm, tie rule, PED and LLR
   arithmetic are in ``spec/detect``.

Interfaces (names fixed)
   - ``dist_lane_valid_i``, ``dist_lane_data_i`` (``vtm_lane_in_t``): credit based, no ready.
   - ``lane_dist_credit_o``: pulse, one input FIFO entry freed.
   - ``kill_mask_i`` (``vtm_ctx_mask_t``).
   - ``lane_rob_valid_o``, ``lane_rob_ready_i``, ``lane_rob_data_o`` (``vtm_lane_out_t``).
   - Parameters K_MAX, MOD_MAX, IN_DEPTH (input FIFO depth, the distributor's initial credit).

Contract
   - One vector every K cycles for 4 <= K <= 16 and every 4 cycles for K below 4, except the
     combinations bounded by the discarded-path unit that ``spec/detect`` lists.
   - A vector with NT below NT_MAX enters at stage 2 (NT_MAX - NT) + 1. A stage drains before it
     accepts a vector whose sizes differ from the vector it holds.
   - Bit-exact with the reference model; LLRs in memory order in ``llr``.
   - A vector whose context's kill mask bit is set leaves with ``tag.killed`` set; every accepted
     vector leaves exactly once.

Microarchitecture
-----------------

The level pipeline and the lane top are described in :doc:`lane`, the discarded-path unit and
the last-level/LLR unit in :doc:`lane_dp_llr`. In short: an input FIFO, seven K-Best level
stages (``vtm_kb_level``: first-child block of 5 pipeline stages, insertion sorter, NC loop),
the DP unit beside them and the last-level/LLR unit. Each level takes K + 6 cycles from its
first parent to its first path one level down (with K parents); a stage that a smaller job
skips passes the vector's context in one cycle.

Measured by the lane tests on their fixed seeds, each test's own make target (macro-cell set
unless named; every output equal to the reference model in LLRs, counters, survivor list and
tag, no bound-checker assertion): FIFO pop to ``lane_rob_valid_o`` of isolated vectors
(``make run-tb_lane_latency``, seed 107): NT = 4 256-QAM K = 16: 200 cycles (target 211);
NT = 4 64-QAM K = 10: 144 (157); NT = 3 256-QAM K = 12: 130 (139); NT = 2 16-QAM K = 4:
55 .. 56 (63); NT = 1 QPSK K = 1: 28 (43); NT = 4 64-QAM K = 4 (a DP-bound size): 92 .. 96
(103); the test-chip set (``make run-tb_lane_tc_latency``) the same within one cycle. Every
interval of ``make run-tb_lane_interval`` and ``make run-tb_lane_tc_interval`` is within its
target (largest 4.06 cycles per vector for a target of 4, NT = 3 16-QAM K = 4 in the
test-chip set). Both used to miss their targets by one or two cycles because the chosen-DP
list reached the last-level unit after its banks were complete (the DP chain lagged the level
pipeline by one to three cycles per DP level), so the DP side set the output time, and in the
test-chip set (K = K_MAX = 4, two spare sorter entries) the stall reached the level stages; the
DP stage now takes the bit-occurrence table from a tap of its ZF completion, which is one stage
shorter (:doc:`lane_dp_llr`).

Timing
------

One level stage alone, ``make syn-lane-level`` (asap7, 2 ns, synthesized netlist before
placement, ideal clock, 30% of the period on each port; stage ST = 6, K_MAX = 16, 256-QAM):
121,160 cells, no RAM macro; worst setup slack +144.5 ps at the slow corner (WC), from input
``up_kb_i`` into the first-child block's first register (``u_fc.s1_q``, logic depth 28);
worst register-to-register setup slack +535.6 ps (WC, the queue's FC pointer through the row
multiplexer into the same register, depth 30); +689.7 ps setup at the fast corner (BC, input
``up_ctx_i`` to output ``up_ctx_ready_o``); hold +96.7 ps (WC) and +44.6 ps (BC). Details in
:doc:`lane`, section "Timing".

The last-level and LLR unit alone, ``make syn-lane-llr`` (the same flow and constraints,
K_MAX = 16, 256-QAM): 261,873 cells, no RAM macro; worst setup slack +205.6 ps at the slow
corner (WC), from input ``dp_llr_cdp_i`` to the relaxed fill's position table
(``u_fill.dpos_tab_q``, logic depth 30); worst register-to-register setup slack +374.2 ps (WC,
an NC loop's head register into its list, depth 34); +662.6 ps setup at the fast corner (BC,
input ``llr_rob_ready_i`` to output ``dp_llr_cdp_ready_o``); hold +87.1 ps (WC) and +40.6 ps
(BC), both on a FIFO pointer's own feedback. Details in :doc:`lane_dp_llr`, section
"Synthesis".

Synthesis of the whole lane
---------------------------

``make syn-unit UNIT=vtm_lane`` (``dv/mk/syn.mk``, ``syn/config/unit.mk``, ``syn/unit.sdc``:
2 ns, 30 % of the period on every port, synthesis and floorplan, timing at both corners) at
the default parameters (the macro-cell configuration's: K_MAX = 16, 256-QAM, IN_DEPTH = 2),
in a large-build slot under a 12 GB address-space limit: did not finish, so there is no cell
count, macro count or slack of the whole lane. Yosys was stopped by the kernel's out-of-memory
killer after 65 min 21 s of wall time (1,180 s of processor time: the machine was shared with
other builds, load 15 to 35 on 8 cores), at 5.9 GB resident, in the technology mapping after
the coarse and fine optimisation passes; the machine's 23 GB were used up by all jobs
together, not by this run's 12 GB limit.

Second data point, the test-chip lane parameters (K_MAX = 4, 64-QAM, IN_DEPTH = 1) by the same
target with the parameters given to the flow (``make syn-unit UNIT=vtm_lane
SYN_UNIT_VARS='VTM_UNIT=vtm_lane VERILOG_TOP_PARAMS="K_MAX 4 MOD_MAX vtm_pkg::MOD_QAM64
IN_DEPTH 1"'``), to run in a large-build slot under the 12 GB limit: it waited 64 minutes for
a free slot (both were held by top-level testbench builds) and was withdrawn before it started,
because it could not have finished in the time left (the last-level unit alone, 261,873 cells,
took 89 minutes on the same machine). It gave no figure either.

Test-chip lane by its own parameters (``make syn-unit UNIT=vtm_lane SYN_UNIT_HIER=1
SYN_UNIT_PARAMS="K_MAX 4 MOD_MAX vtm_pkg::MOD_QAM64 IN_DEPTH 2" SYN_UNIT_TAG=tc``: the values that
``vtm_top_testchip`` gives its lane, ``LANE_DEPTH = 2`` being the lane's IN_DEPTH there, not the 1
of the lane test's test-chip set; ``SYN_UNIT_PARAMS`` is passed to the flow's
``VERILOG_TOP_PARAMS``, ``dv/mk/syn.mk``), on the RTL before the DP and LLR units' second area
step (:doc:`lane_dp_llr`): no figure. A first run with ``MOD_MAX 2`` stopped in the front end
after 20 s (slang takes no integer for the enumerated parameter; the option's help now gives the
value by its package name). The run with the value by name waited for a synthesis slot from 22:25
to 23:11 UTC (all three held by other units' runs) and was withdrawn so that the DP unit's run
could take the next slot; it could not have finished by the end of this work (the macro-cell
lane's hierarchical synthesis alone took 2 h 14 min). No cell count, macro count, slack or peak
memory of the test-chip lane is measured.

A second run at the macro-cell parameters (same RTL, same target, ``JOBS=2``, at low priority,
12 GB address-space limit) got through the coarse and fine passes in about 56 minutes and was
stopped by the out-of-memory killer at 7.4 GB resident when ABC's technology mapping of the
flat lane began, while a whole ``.ci/run`` and other syntheses shared the machine: again no
figure. The lane's parts are timed alone (above): each meets 2 ns.

Third run, hierarchical: ``make syn-unit UNIT=vtm_lane SYN_UNIT_HIER=1`` with
``SYNTH_MINIMUM_KEEP_SIZE=10000`` in the environment (the keep size of ``make synth``), macro-cell
parameters, on a quiet machine: Yosys from 12:58 to about 15:12 UTC, peak 5.3 GB; 1,569,447
cells (the seven level stages 895,404, about 128,000 each; the discarded-path unit 379,059; the
last-level and LLR unit 285,876; the lane's own logic 9,108; no RAM macro). Its floorplan and
timing step (OpenROAD, 7.8 GB) had not finished when this page was written, so the unit
target's own report with port budgets is missing. The same netlist timed alone with its clock
in ``make synth`` (OpenSTA, :doc:`../synthesis`, "Macro-cell top"): worst register-to-register
setup -337.2 ps at the slow corner, 8,334 failing endpoints, all from the LLR calculation's
chunk counter ``u_llr/u_calc/ch_q`` (through the LLR unit's issue and hand-over logic to the
enables of the sorter's list, the LLR banks' tables, the fill stage's results, the sorter's
output pairs and the next-child lists); +868.2 ps at the fast corner; hold +78.9 ps (WC) and
+36.7 ps (BC). Not fixed (:doc:`../known-issues`).

What was run
------------

On the RTL of this page:

- Lint: ``make lint-verilator-<top> lint-slang-<top>`` for ``vtm_lane``, ``vtm_kb_level``,
  ``vtm_dp_unit``, ``vtm_llr_unit``, ``vtm_top_macro`` and ``vtm_top_testchip``: clean;
  ``make lint-format``: clean.
- Elaboration: ``make elab-vtm_lane`` (182 s, 2.3 GB), ``elab-vtm_llr_unit``,
  ``elab-vtm_kb_level``, ``elab-vtm_dp_unit``: no latch, ``check -assert`` clean.
- Lane tests, each by its own target on its fixed seed (``dv/mk/tb_lane.mk``): ``make
  run-tb_lane_<test>`` and ``make run-tb_lane_tc_<test>`` for sizes, streams, interval,
  corners, ties, pressure, latency and dp_hold: all 16 TEST PASSED, 0 scoreboard errors; the
  latencies and intervals are those of section "Microarchitecture" (largest latency 200 cycles
  of 211 at 4 x 4 256-QAM K = 16).
- Syntheses: ``make syn-lane-llr``, ``make syn-lane-level`` and ``make syn-unit UNIT=vtm_lane``,
  figures above.
- Signed-cast audit (Yosys ``read_slang`` takes a bit-select or part-select of a vector whose
  type is a signed typedef as signed, where the language, and Verilator, make it unsigned: a
  size cast or a signed context then sign-extends it in synthesis and zero-extends it in
  simulation). Read: every bit-select, part-select, element select, member access and cast of
  a value of a signed type in ``rtl/lane`` (the package types ``vtm_sym_t`` and
  ``vtm_coef_t`` with the structs and arrays built from them, the local types of
  ``vtm_kb_fc`` and ``vtm_dp_zf`` (``prod_t``, ``lval_t``, ``cd_t``, ``coef_t``),
  ``vtm_llr_calc`` (``llr_t``) and ``vtm_kb_level`` (``slvl_t``), and the ``logic signed``
  fields of ``vtm_rz_cplx_t`` in R and z), found by a scan of the elaborated lane for every
  select whose result slang types as signed, then each site read in the source:

  - There is no bit-select or part-select of a signed-typedef value in ``rtl/lane``. The only
    selects that slang types as signed are the row selects of the two-dimensional product
    arrays of ``vtm_dp_zf`` (``s1_px_d[e]``, ``s1_py_d[e]``, ``s1_px_q[e]``, ``s1_py_q[e]``),
    each followed by an element select, at the element's own width.
  - The sites named for checking: ``vtm_kb_fc`` stage 2, ``lval_t'(s1_q.px[j])`` and
    ``lval_t'(s1_q.py[j])`` (elements of a ``prod_t`` array: signed in the language and in both
    tools, sign extension intended); the thresholds ``lval_t'(s1_dmul_q[...])`` and
    ``-lval_t'(...)`` (elements of an unsigned array: zero extension in both, intended, the
    multiples of d are not negative); stage 3, ``MAG_W'(s2_q.l)`` and ``MAG_W'(s2_cd_q[i])``
    (a member of type ``lval_t`` and an element of a ``cd_t`` array: sign extension in both,
    intended) inside ``unsigned'(...)``. ``vtm_dp_zf``: ``signed'(row_i.cx[j])``,
    ``signed'(row_i.cy[j])`` and ``signed'(row_i.zp)`` (same width, no extension); the products'
    symbol argument ``-in_pair_i.path[e].sym[j].im`` (a ``vtm_sym_t`` member negated at its own
    width); stage 3, ``s2_l_q[e] >= 0`` (a signed compare of an ``lval_t`` element in both),
    ``lval_t'(s2_thr_q[k])`` (unsigned element, zero extension), ``MW'(s2_l_q[e])`` and
    ``MW'(s2_cd_q[i])`` (sign extension of signed elements in both).
  - The diagonal ``r[i][i].re[RZ_W-2:0]`` in ``vtm_kb_row``, ``vtm_kb_level`` and
    ``vtm_llr_unit`` is a part-select of a ``logic signed`` struct field (not a typedef), which
    both tools take as unsigned; it is zero-extended or concatenated, as intended.

  Changed: nothing; no site of ``rtl/lane`` reads differently in the two front ends. As a
  cross-check (a throw-away bench, not a make target), every module of ``rtl/lane`` below the
  unit tops (``vtm_kb_row``, ``_fc`` for four row and part choices and two constellation
  limits, ``_sorter``, ``_sib``, ``_nc``, ``_dpq``, ``vtm_dp_zf`` for three row choices,
  ``_nbo``, ``_tag``, ``_pack``, ``_sort``, ``_stage``, ``vtm_llr_bank``, ``_fill``,
  ``_calc``) was read by Yosys ``read_slang``, written back out by Yosys as plain Verilog
  after ``proc`` and ``flatten``, and simulated in Verilator beside the original RTL with the
  same random inputs for 200,000 cycles, every output compared each cycle: equal everywhere,
  except ``vtm_llr_calc`` with an NT above NT_MAX in its input (an index past the end of the
  LLR assembly register: undefined in Yosys's reading, which the bench simulates as 0, and
  data in Verilator's; NT is at most NT_MAX
  wherever the unit is used, and with legal NT the outputs are equal). The same bench showed
  the difference on a small module with a part-select of a signed-typedef value, so it can see
  this kind of fault. The lane has not been simulated as a synthesized netlist.
- Planted bug, in a copy of the lane (``TB_LANE_RTL_F`` and ``TB_LANE_BUILD`` pointing at it):
  in ``vtm_kb_fc`` stage 2 the x products enter L zero-extended
  (``lval_t'(unsigned'(s1_q.px[j]))``), which is what a front end that zero-extends that select
  would build. ``make run-tb_lane_streams`` on the copy: TEST FAILED, 10,785 scoreboard errors
  (LLR bytes, counters, survivor PEDs and symbols) in 1,024 vectors. The product RTL is
  unchanged.
