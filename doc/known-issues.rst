Known issues
============

Features not built, limits of what is built, tests that fail and targets not met, each with its
reason. The section "Tests that fail" lists the same tests as ``dv/known_failures.txt``.

Features not built
------------------

None: the rotation replay (``vtm_rot_replay``, :doc:`units/vtm_rot_replay`) and the debug unit
(``vtm_dbg``, :doc:`units/vtm_dbg`: counters, trace, capture; single-step in the job manager)
are in the design and in both top-level configurations. Single-step is exercised by
``top_dbg_step`` (:doc:`testplan`).

Limits of the design as built
-----------------------------

- One status write per ring in flight: a ring completes its jobs in ring order and starts the
  status write of the next job only after the B response of the previous one has returned
  (``vtm_ring_ctrl``, completion states request, acknowledge, finish). A ring fed with tiny jobs
  that all ask for status write-back therefore completes at most one job per status-write round
  trip through the interconnect. Other rings are not held up (``vtm_status_arb`` takes one
  request per cycle from any ring).
- ``vtm_fifo`` with DEPTH = 1 takes a push in the cycle its entry leaves (one transfer per cycle,
  as every other depth), so its ``in_ready_o`` is ``~out_valid_o | out_ready_i``: a
  combinational path from the output side's ready to the input side's ready, through one gate
  (stated in its header; DEPTH >= 2 keeps a registered ready). The one-entry instances: the DP
  context FIFO of each lane level stage (``vtm_kb_level``), whose ready now follows the DP
  stage's context ready (itself an AND of registered FIFO readies), and the lane's input FIFO
  in the test-chip parameter set of the lane test (IN_DEPTH = 1; both top-level configurations
  use 2), whose ready nothing reads (the distributor sends on credits). With IN_DEPTH = 1 the
  credit loop (pop, credit pulse in the next cycle, send, FIFO output) lets the lane pop at most
  one vector every three cycles, above the lane's fastest interval of four. Every other
  ``vtm_fifo`` instance of ``rtl/`` has DEPTH 2 or more.
- DP-bound sizes: for the combinations of NT, constellation and K that the detection chapter
  lists (section "Interval and latency contract" of ``spec/detect``) a vector with a long
  chosen-DP list holds a lane stage for up to ceil(W / 2) cycles instead of I. Among them is
  4 x 4 16-QAM at K = 3 and 4 (W = 12: up to 6 cycles instead of 4). 4 x 4 64-QAM at K = 10,
  the size of the throughput target, is not DP-bound. How often it happens is measured by
  ``make run-tb_lane_dp_hold`` (macro-cell set, seed 108) and ``make run-tb_lane_tc_dp_hold``
  (test-chip set, seed 208): per size 200 vectors at a random SNR of 0 to 30 dB in steps of
  5 dB, streamed alone; a vector holds a DP place beyond I when its chosen-DP list takes more
  than I transfers (one per cycle) at the DP unit's output, the longest list of the vector.
  Macro-cell set, vectors of 200 that hold a place beyond I (longest list, in entries):

  - 4 x 4 256-QAM K = 4: 10 (5 %; 11 entries, 6 cycles);
  - 4 x 4 16-QAM K = 4, 64-QAM K = 4: 3 each (1.5 %; 9 and 10 entries, 5 cycles);
  - 4 x 4 64-QAM K = 3, 256-QAM K = 3: 2 each (1 %; 9 entries, 5 cycles);
  - 4 x 4 16-QAM K = 3: 1 (0.5 %; 9 entries, 5 cycles);
  - none (0 %) for every other DP-bound size: NT = 3 64-QAM K = 4, 5; NT = 3 256-QAM K = 4 .. 8;
    4 x 4 16-QAM K = 5; 4 x 4 64-QAM K = 5 .. 8; 4 x 4 256-QAM K = 5 .. 11 (longest lists 7 to
    11 entries, at most I cycles).

  Test-chip set: 4 x 4 64-QAM K = 4: 4 (2 %; 11 entries, 6 cycles); 4 x 4 16-QAM K = 3 and 4:
  1 each (0.5 %); 4 x 4 64-QAM K = 3 and NT = 3 64-QAM K = 4: none. No vector of either run
  came near the worst case ceil(W / 2) of its size (largest 6 cycles where the bound allows
  6 to 13).
- QR engine latency: the specification's schedule estimate was about 181 cycles from the first
  input element to the first output vector (4 x 4, four y). Measured by ``make run-tb_qr_perf``
  (seed 205, unit level): 175 cycles for an isolated 4 x 4 tile with four y, up to 196 cycles on
  a 40-cycle grid of such tiles, up to 192 in a back-to-back stream (mean interval 38.03
  cycles). Both are within the targets (200 cycles, 40 cycles), with 4 cycles of latency margin.
  The engine admits tiles by two rules from its stage schedule (spacing by the previous tile's
  largest stage operation count, and a backlog of at most 100 operations per stage) so that a
  stream does not queue inside it.
- QR engine size (target not met): the target is at most 130,000 cells for one engine in
  ``make syn-qr``; the macro-cell configuration has two engines. ``make syn-qr`` counted 389,903
  cells for the RTL with a register bank per stage. The RTL now has one bank shared by the stages
  (no whole-slot copies, six tile slots instead of nine): ``make syn-qr`` counts 382,900 cells for
  it (best figure, one run; WC setup +292.0 ps), because the reads of every stage from six slots
  cost about what the smaller bank saves. A second run with a further change did not fit in the
  time. The processors alone are 165,000 cells of the 382,900 (:doc:`units/vtm_qr_engine`,
  "Area"), and three of them are busy 70 to 90% of each 40-cycle interval, so the target needs
  more than a bank change:
  see that section for what would have to change.
- Detection lane latency margin: the level pipeline takes exactly K + 6 cycles per level. The
  last-level and LLR unit takes about 3K + 16 cycles, above its share 2K + 25 of the
  specification's lane formula for K above 9, because the 2K - 1 last-level announcements start
  only when all K parents are sorted; the whole-lane targets of the measured sizes are met
  (``make run-tb_lane_latency``, seed 107: 4 x 4 256-QAM K = 16: 200 cycles of 211; 4 x 4
  64-QAM K = 10: 144 of 157; 4 x 4 64-QAM K = 4: 92 to 96 of 103; smallest margin 7 cycles).

- Direction store full: the rotation replay always takes a record (``qr_rep_ready_o`` is 1),
  because the job manager allocates a record entry to a group before it dispatches the group's
  TILE_H tile and holds the tile while its engine has no free entry. A full store therefore
  stalls the job manager's dispatch of TILE_H tiles, not the QR engine at its record port;
  stalling the engine there could deadlock (its older tiles' vectors and the replay's vectors
  leave through the distributor in dispatch order). ``top_replay_store_full`` checks the held
  TILE_H tiles.
- Tile slots: SLOTS = 12 (macro cell) and 14 (test chip) are sized by estimate
  (:doc:`performance`); the increase from 8 did not change the measured throughput, and no
  test measures the test chip's rate with groups above four vectors, so the test chip's 14
  slots are not shown to be the smallest that sustain its lane.

Specification and package
-------------------------

No disagreement between this specification and ``vtm_pkg`` is recorded. (``vtm_retire_t``
carries the AWADDR of the failing write burst, so ERR_ADDR after ST_WR_ERR is the address the
register map gives.)

Tests that fail
---------------

These tests are in ``make test`` and fail; ``dv/known_failures.txt`` lists the same, so CI
reports them without failing. Figures from ``make test`` on a clean clone.

- ``top_throughput`` (seed 111): the specified job (4 x 4 64-QAM K = 10, 4,096 vectors, 12
  subcarriers per H) completes bit-exact, but the lanes take one vector every 3.242 cycles
  (target 2.5; best figure, SLOTS = 12 and a six-tile QR queue in the distributor: 4,096
  vectors in 13,278 cycles from the first one a lane took). Read utilisation 53.4 % and write
  60.0 % at the target rate are below their targets (60 %, 75 %). Two attempts: with SLOTS = 8
  and a four-tile queue the figure was 3.244 to 3.257, so more tile slots and a deeper queue
  did not move it, and the estimate of :doc:`performance` that the slots were the limit is
  wrong. The 341 groups take 13,278 cycles, about 78 cycles per group per engine, twice the QR
  engine's interval; at most 7 of the 8 record entries of an engine were in use and the entries
  were never all taken. The bubble that halves the engines' rate is not found. Even with no
  stall after the first group the lanes wait about 120 cycles for the first group's TILE_Y
  vectors (the replay's latency after the record), which by the estimate of :doc:`performance`
  ("Start of a job") leaves about 2.53 cycles per vector over this job, so the target as
  measured (from the first vector taken) needs the start-up wait hidden as well.

``tb_lane`` (every lane test on one seed, for interactive use) is not in ``make test``.

Targets not met and checks not run
----------------------------------

- Throughput target: see ``top_throughput`` above.
- ``make syn-lane-llr`` (the lane's last-level and LLR unit alone, asap7, 2 ns, before
  placement): run twice; worst slow-corner setup slack -204.4 ps on the first run and -29.5 ps on
  the second (final RTL), from the input ``lvl_llr_kb_i`` into the first-child block's first
  register (``u_fc.s1_q`` of ``vtm_kb_fc``), with the 30 % port budget of ``syn/lane``. The
  unit now registers that input (a two-entry ``vtm_fifo`` in front of the first-child block, one
  cycle of latency), so the path starts at a flop; ``make syn-lane-llr`` has not been run on
  that RTL, so whether the unit meets 2 ns is not known.
  ``make syn-lane-level`` meets 2 ns (+34.1 ps), on the RTL before its last edit (a logically
  equal pass condition, not synthesized again).
- ``make syn-unit`` figures of ``doc/synthesis.rst`` predate the last changes of the job manager
  and the write DMA; the DP unit and the whole lane were not synthesized.
- ``make synth`` (macro-cell top) and ``make pnr`` (test-chip top through the layout flow) have
  not been run; the gate-level simulation of a synthesized netlist has not been run.
- The detection lane is not verilated as a hierarchical block (Verilator ``hier_block`` on
  ``vtm_lane``) in the top-level testbench: Verilator 5.052 verilates a hierarchical block
  with ``--lib-create`` and every source file of the build, keeps the testbench packages in that
  build although the block does not use them, and refuses ``--lib-create`` with ``--timing`` when
  any of them has a delay or a ``fork ... join_none`` ("Unsupported: --lib-create with --timing
  and delays"); the lane itself has none. Passing the packages as a library file (``-v``), or
  letting Verilator find them by name (``-y``), still loads them into the block's build as soon
  as the testbench top is named. The hierarchical references of the tests into ``vtm_top``,
  which hierarchical verilation does not allow either, are replaced by the bound probe
  ``vtm_top_probe``.
- Coverage (90 % of lines and branches), the mutation run (30 planted faults drawn with shuf) and
  formal proofs beyond the FIFO, round-robin arbiter and credit counter are not set up. The
  covergroups of the top-level environment are reported by ``make dv-top-coverage`` and are
  partly hit (NT x constellation x K 109 of 256 bins; ring states idle, draining and aborting
  not seen in that report, which predates ``top_ring_drain``; ``make dv-top-coverage`` was not
  run since).
- Planted-bug runs were made once each on copies of the design (wrong LLR bit, dropped AXI beat,
  late interrupt at the top; wrong LLR bit, reversed tie order, dropped credit in the lane;
  wrong CORDIC direction, wrong normalisation constant, dropped record flag, dropped tile-buffer
  beat in the QR and tile-buffer tests; in ``vtm_fifo`` a one-entry ready that ignores
  ``out_ready_i``, caught by ``make run-common_fifo_d1`` (bound checker) and by the proof of
  ``make formal-fifo``; the distributor's R store also written by single-tile groups, at the top,
  caught by ``top_replay_random`` through the LLRs), and each was caught; they are not kept as a
  make target.

- CI time: the aim is ten minutes and the target of the build work was ``.ci/run`` within 12
  minutes on 8 cores and within 45 on 2. Not met: the figure measured on 8 cores is in the
  README's build section; the 2-core figure was not measured. The Yosys check of
  ``vtm_top_macro`` (``dv/scripts/vtm_elab.py``, no flattening) needs 2.2 GB instead of 9 GB but
  took 19 minutes on a shared machine; ``.ci/run`` runs it beside ``make test``.

Verification not written
------------------------

- Unit tests of the register file, the APB crossing, the job manager, the read DMA, the write
  DMA, the output reorder and the distributor: none exists; these units are tested only through
  the top-level tests (:doc:`testplan`).
- The top-level tests read internal handshakes through bound probe modules
  (``dv/tb/vtm_probe_bind.sv``): ``vtm_top_probe`` connects to wires of ``vtm_top`` by name, so
  renaming those wires breaks the build of the testbench; the replay probes connect to ports of
  ``vtm_rz_dist`` and ``vtm_job_mgr``. The abort tests check the aborted ring themselves,
  because the system model has no abort.
- Only one seed per test runs in ``make test``.
