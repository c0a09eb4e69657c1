Known issues
============

Features not built, limits of what is built, tests that fail and targets not met, each with its
reason. The section "Tests that fail" lists the same tests as ``dv/known_failures.txt``.

Features not built
------------------

None: the rotation replay (``vtm_rot_replay``, :doc:`units/vtm_rot_replay`) and the debug unit
(``vtm_dbg``, :doc:`units/vtm_dbg`: counters, trace, capture; single-step in the job manager)
are in the design and in both top-level configurations. Single-step is exercised by
``top_dbg_step`` and the held STEP credit by ``top_dbg_step_credit``;
the trace's ERROR, ABORT and descriptor-error events by ``top_dbg_trace_err``, the debug
throughput cost on the throughput target's job by ``top_dbg_cost_g12`` (:doc:`testplan`). The
trace's dropped-event count is checked by the trace's unit tests (``tb_dbg_trace_*``, which drive
the event inputs directly and overflow the event queue); at the top level TRACE_DROPPED stayed 0
in every run of ``top_dbg_trace`` and ``top_dbg_trace_err``. The saturation of TRACE_DROPPED at
2^32 - 1 is checked only by ``make run-tb_dbg_trace_sat``, which is not in ``make test``: it
runs 17.8 million cycles (1,773 s with its build at a machine load of about 16).

Of the next release (the requirements' list): per-ring bandwidth regulation and coarse clock
gating are built. Sorted QR with column ordering is specified (:doc:`spec/qr`, "Column ordering
(next release)") and in the reference model behind descriptor word 13 bit 0 (``make
run-model_ord`` checks the model against the specification and NumPy), but not in the RTL: the
block refuses the bit (descriptor validation rule 9), and no test checks that refusal for bit 0
in particular (the top-level bad-descriptor stimulus sets bit 31 of word 13). Its metric (the sum
of the absolute values of the real and imaginary parts per column) gives the Euclidean-norm order
for 55.5 % of random 4 x 4 H (``make run-model_ord``); its effect on the error rate was not
simulated. Eight layers on eight antennas, a priori LLR input and MMSE-regularised
pre-processing are not started.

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
- QR engine latency: the specification's schedule estimate was about 181 cycles from the first input
  element to the first output vector (4 x 4, four y). Measured by ``make run-tb_qr_perf`` (seed 205,
  unit level, with the operand register that S4's 2D processor got for timing): 178 cycles for an
  isolated 4 x 4 tile with four y, up to 199 cycles on a 40-cycle grid of such tiles and in a
  back-to-back stream (one tile every 40.00 cycles); at the top level (``make run-top_qr_interval``)
  H-in to R-out at most 198 cycles. Both are within the targets (200 cycles, 40 cycles), with 1
  cycle of latency margin (175 and 196 before that register). The engine spaces first elements by
  the largest of the tile's busiest-stage operation count and ceil(L / 5) of each tile inside (L a
  per-size latency bound), so that its count of five tiles never holds a tile offered at the
  40-cycle interval (:doc:`units/vtm_qr_engine`, "Global controller"). The bounds L are latencies
  measured by ``tb_qr_perf`` plus 24 cycles, not derived from the schedule (measured before S4's
  operand register, which added up to 3 cycles; the 24-cycle margin covers them, the table was not
  measured again); smaller sizes back to back now go at 15 to 40 cycles per tile (10 to 35 with the
  earlier rule), for which no target exists.
- QR engine size (target not met after the attempts of three releases): the target is at most
  130,000 cells for one engine in ``make syn-qr``; the macro-cell configuration has two engines.
  Best figures: 227,111 cells hierarchical (``make synth`` run 6, RTL of ``10d4e32``; 247,564 in
  run 5) and 276,017 flat (``make syn-qr`` on rtl/qr of e2b3cd7, WC setup +105.8 ps). The changes
  of the earlier attempts:
  one read port per bank slot instead of reads of any column of any slot in every stage, five bank
  slots, four normalisation units, 3-bit tags, no flops for record bits no size sets, direction
  registers sized per processor, the shared micro-rotation module. This release: gain compensation
  in one register stage with digit terms that need no sign extension (``vtm_qr_csd``, exhaustive
  test ``tb_qr_csd``); record bits read from the stages' direction registers instead of carried down
  the pipeline (S2, S3, S4); the Householder 3D processor folded (17 micro-rotations twice through 9
  stages, ``vtm_qr_mrot3s``; ``make syn-unit UNIT=vtm_qr_proc3d`` 32,613 to 18,916 cells, WC +462.5
  ps). The engine with these changes was synthesized whole only inside ``make synth`` (run 6,
  227,111 cells); ``make syn-qr`` (flat) was not run on it; by Yosys's generic gates (``synth
  -noabc``) it went from 199,392 to 184,480 (184,444 with the shared micro-rotation module, ``make
  netlist-qr``). Two chained four-operand micro-rotations
  per register stage miss 2 ns (``make syn-unit UNIT=vtm_qr_proc4d``: WC -271.7 ps) and were taken
  back. What keeps it above the target: the micro-rotation adders are about three quarters of each
  processor and S1, S2 and S4 are 70 to 90 % busy, so they cannot be folded; the register bank
  (71,000 cells in the last measured run, 10,090 flops with enables and a four-writer select) needs
  four write ports, which the RAM wrappers do not give. Not tried: moving IM 1 of NR = 4 from S2 to
  an unfolded S3 with a 2D mode and folding the 4D processor (about half of its 63,000 gates; it
  changes the pass table and the stage controllers). ``make netlist-qr`` passes on the current RTL
  (the six tests on its gate netlist); ``make netlist-qr-mod64`` was not run.
- Detection lane latency margin: the level pipeline takes exactly K + 6 cycles per level. The
  last-level and LLR unit takes about 3K + 16 cycles, above its share 2K + 25 of the
  specification's lane formula for K above 9, because the 2K - 1 last-level announcements start
  only when all K parents are sorted; the whole-lane targets of the measured sizes are met
  (``make run-tb_lane_latency``, seed 107: 4 x 4 256-QAM K = 16: 201 cycles of 211; 4 x 4
  64-QAM K = 10: 145 of 157; 4 x 4 64-QAM K = 4: 94 of 103; smallest margin 7 cycles, NT = 2
  16-QAM K = 4: 56 of 63).

- Direction store full: the rotation replay always takes a record (``qr_rep_ready_o`` is 1),
  because the job manager allocates a record entry to a group before it dispatches the group's
  TILE_H tile and holds the tile while its engine has no free entry. A full store therefore
  stalls the job manager's dispatch of TILE_H tiles, not the QR engine at its record port;
  stalling the engine there could deadlock (its older tiles' vectors and the replay's vectors
  leave through the distributor in dispatch order). ``top_replay_store_full`` checks the held
  TILE_H tiles.
- Tile slots: SLOTS = 12 (macro cell) and 14 (test chip) are sized by estimate
  (:doc:`performance`); the increase from 8 did not change the measured throughput (the reorder
  slots were the limit then), SLOTS = 8 has not been measured with 128 reorder entries, and no
  test measures the test chip's rate with groups above four vectors, so the test chip's 14
  slots are not shown to be the smallest that sustain its lane.
- Output reorder entries: 128 in the macro cell (was 64) so that a K = 10 stream at the target
  rate fits (:doc:`performance`); this doubles the reorder RAM. The test chip keeps 16 for its
  one lane; no test measures whether 16 sustain that lane's rate.

- DP and LLR unit queue depths: the vector-count queues of the DP unit (slices 3, K-Best side
  sizes 2, list side sizes 4, K-Best tokens 4, last-level slices 5) and of the LLR unit (tags
  10, constellations 9) are the highest fill their lane tests reached plus one, not bounds
  (:doc:`units/lane_dp_llr`, "Queue depths"). A run of vectors with chosen-DP lists near the
  bound W, which no test drives (the tests' longest lists have 7 to 10 entries where W allows
  25), can fill them and stall a level stage for some cycles, where the earlier depths gave more
  room; whether that lengthens the interval of a size that is not DP-bound was not measured.
  Results cannot change (every queue is in vector order). The two queues that hold lists (the
  completed pairs, the discarded paths) keep their structural depths.
- Rotation replay arithmetic: the replay and the QR engine's processors use one micro-rotation
  module, ``vtm_qr_mrot`` (word width, vectoring or rotation only, the kinds that arrive, a
  Brent-Kung adder ``vtm_qr_add`` as parameters), and one gain compensation, ``vtm_qr_csd``;
  the replay's copies are gone. The engine's folded Householder 3D stage keeps its own
  ``vtm_qr_mrot3s``, so the replay's Householder 3D words equal the engine's by the tests
  (``tb_replay_*`` against the model) only. With the shared module ``vtm_qr_proc4d`` is 61,860
  cells (``make syn-unit UNIT=vtm_qr_proc4d``, 60,632 before, +2.0 %; its micro-rotations are
  proved equal to the old ones by Yosys and ABC on every instance, so the growth is of the
  synthesis, not explained further). The proof that the Re pass's lane-1 compensation equals
  the old one timed out after 7 minutes (undecided); only the replay tests cover it.
- Tile buffer storage: the banks are masked 1R1W row RAMs (even and odd rows of all slots, one
  copy per read path, ``vtm_ram_1r1w_wm``), not one RAM per bank across the slots: a bank across
  the 12 slots is 3,072 bits, below the layout flow's 4,096-bit macro threshold, and a beat writes
  its lanes into two rows. The architecture's units section (tile buffer) has no write mask;
  this design needs one (:doc:`units/vtm_tile_buf`).

- Dispatch turns: a ring whose offered tile waits only for a tile slot (a TILE_Y tile for its
  group's engine, a group's opening tile while an engine has a free record entry) keeps its
  weighted turn, and the dispatcher takes no other ring's tile until the slot frees (the fix of
  a starvation that ``top_bw_share`` found: a TILE_Y tile of a group on engine 1 lost every turn
  while engine 0 had the one free slot; :doc:`units/vtm_job_mgr`). In ``top_bw_share``'s
  window A the unregulated rings took 1,579 tiles (the 1,600 before the fix were measured while
  ring 0 starved; ring 0 now takes 60 tiles there, and a variant with slot reservation, tried and
  not kept, took 1,580 and failed the test's share check: :doc:`units/vtm_job_mgr`, "Slot
  reservation"); ``top_throughput`` is unchanged. A ring whose tile waits for a record entry still
  leaves its turn
  (the entries' deadlock freedom), and other rings' opening tiles may take a freed entry first,
  so its progress is not guaranteed by a bound; the bound checker ``vtm_job_mgr_disp_chk``
  bounds only the waits for a slot: its count restarts while the ring's offered tile waits for a
  record entry (a TILE_H tile that opens a group while no engine has a free entry).
  ``tb_jobmgr_recwait`` (both parameter sets) runs such traffic: a WEIGHT 1 ring among WEIGHT 15
  rings with scarce record entries takes about its weighted share (macro cell: 32 of 3,237
  tiles, weighted 30), while its waits summed across its record waits exceed the bound (120
  other tiles against 105; test chip 24 against 15); ``top_disp_rec_wait`` runs the same at the
  top level on both configurations. The tests' floor of a quarter of the weighted share is
  their own criterion: the specification fixes no share for a ring that waits for record
  entries.

Specification and package
-------------------------

No disagreement between this specification and ``vtm_pkg`` is recorded. (``vtm_retire_t``
carries the AWADDR of the failing write burst, so ERR_ADDR after ST_WR_ERR is the address the
register map gives.)

Tests that fail
---------------

These tests are in ``make test`` and fail; ``dv/known_failures.txt`` lists the same, so CI
reports them without failing. Figures from each test's make target (``make run-<test>``) on
the design as it is now.

- ``top_throughput`` (seed 111): the specified job (4 x 4 64-QAM K = 10, 4,096 vectors, 12
  subcarriers per H) completes bit-exact, and the lanes take one vector every 2.516 cycles (target
  2.5: 4,096 vectors in 10,304 cycles from the first one a lane took, in the ``.ci/run`` rehearsal
  of 0262bd9 (and of 81e5c54), with the tile buffer's and the distributor's new registers; 10,310
  in that of
  3373239, 10,304 before this release's area work and bandwidth regulation, 10,302 before the QR
  admission change; which change costs the 6 cycles was not traced (the output reorder's lane
  entries add a cycle to each vector's path, the level stages' context queues have three entries
  instead of four, the replay's latency is 124 cycles instead of 127); four lanes that never wait
  need 10,233, and the target allows 10,237). Read utilisation 53.4 % and write 60.0 % at the target
  rate are below their targets (60 %, 75 %). It was 3.242 cycles per vector: a per-cycle trace
  showed the distributor waiting for a reorder slot in 8,987 of the 13,278 cycles, because the
  vectors of a K = 10 stream hold their slot about 190 cycles (64 slots allow one vector per 3
  cycles) and because the lowest-index lane choice queued runs of consecutive vectors in lane 0
  while the other lanes were idle (:doc:`performance`, "Output reorder entries and the lane
  choice"); the macro cell now has 128 reorder entries and the distributor chooses lanes round
  robin, preferring a lane with all its credits. What is left was traced on the RTL of
  ``10d4e32`` (10,303 cycles; a per-cycle probe in a build folder, :doc:`performance`, "Start of
  a job"): every lane wait lies in the job's first 330 cycles. After the first group's four
  TILE_H vectors the distributor waits 109 cycles for replay 0's first TILE_Y vector (the
  replay's latency after the record) while engine 1's TILE_H vectors wait behind it in tile
  order; then, up to about cycle 1,175, engine 0's groups come at the replay's pace of one
  vector per 4 cycles (0.375 vectors per cycle, below the lanes' 0.4). After that no lane waits;
  the record entries, tile slots and read DMA never held a vector the distributor waited for.
  Meeting 2.5 as measured would need that start hidden: a shorter replay latency, or later
  groups' TILE_H vectors sent ahead of the first group's TILE_Y vectors (about half the first
  wait, estimate); neither is built.

``tb_lane`` (every lane test on one seed, for interactive use) is not in ``make test``.

Targets not met and checks not run
----------------------------------

- Throughput target: see ``top_throughput`` above.
- Bandwidth regulation and clock gating. Regulation off changes no cycle: a copy of the design whose
  buckets are always eligible, never wait and never charge (``vtm_jm_bw_bucket``'s outputs tied, in
  the build folder) and the product with regulation off, built from one tree with this release's
  test environment, give identical logs line for line in ``make run-top_throughput`` (4,096 vectors
  in 10,310 cycles at the lanes, 2.518 cycles per vector; doorbell to interrupt 10,944 cycles;
  12,876 core cycles), ``make run-top_latency`` (every size's latency equal, worst 602 cycles at
  4x4, mod 3, K = 16; 97,554 core cycles) and ``make run-top_qr_interval`` (6,193 core cycles, 180
  tiles, none kept past the 40-cycle interval); macro cell. Single-step, a bad descriptor and a read
  error on a throttled ring are tested by ``top_bw_step_err`` (test chip, passes).
  ``top_bw_drain_abort`` passes on both configurations since the test environment's checkpoint was
  corrected (it compared a still running ring's interrupt events with the untimed model's,
  :doc:`units/vtm_job_mgr`, "What was run (bandwidth regulation)"); the RTL's RING_DONE was right.
  The clock gate's mapping and the clock-gating check were run through synthesis and floorplan for
  one unit with a gate, not through routing: ``make syn-unit UNIT=vtm_cg_ctrl`` maps vtm_clk_gate to
  one ICGx1_ASAP7_75t_R cell (84 cells in all, synth_stat.txt and the timing report), and the timing
  report times the cell's enable as a clock-gating check (OpenSTA: "rising clock gating-check
  end-point clocked by core_clk"): worst clock-gating setup slack +1,283.1 ps at WC and +1,346.5 ps
  at BC (from the test_mode_i input with its 600 ps input budget), hold +169.1 ps at WC and +80.6 ps
  at BC (from the hang-over counter). The report's check (``syn/check_timing.sh``) fails when a
  gate's clock-gating setup slack is negative (hold too from the clock tree on) or the section is
  missing; it was run on broken copies of that report. Not checked: that the number of gate cells
  equals the number of vtm_clk_gate instances (a flow without the OPENROAD_CLKGATE define would map
  the gate to a wire and report 0 gate cells without failing). The whole block's gates (``make
  synth``) and the layout flow's clock tree through them were not run. A killed tile or vector that
  never leaves its unit keeps that unit's clock on (power only). At a low rate a ring's descriptor
  read needs its own cost plus the largest tile cost in tokens (23 beats on the macro cell, 39 on
  the test chip), so a throttled ring's jobs run one after another.
- Detection lane area (not met after two attempts): target at most 500,000 cells per lane (``make
  syn-unit UNIT=vtm_lane``, flat, K_MAX = 16, 256-QAM). Best measured whole-lane figure: 910,121
  cells, the lane of the second attempt in ``make synth`` run 6 (RTL of ``10d4e32``, hierarchical,
  keep size 10,000; 1,230,431 for the first attempt's lane in run 5, 1,569,447 before the first
  attempt); the lane was not synthesized flat. First attempt (the release before): key-and-slot
  lists
  with payload tables in the sorter and NC loop, packed R/z rows kept only as far as a stage needs
  them, row constants made once per vector, a slimmer first-child block and DP context, a smaller DP
  unit, compact LLR tables. Second attempt: no payload read by slot between the sorter, the NC loop
  and the DP store (the loop copies each handed-over payload from the same sorter slot, the DP store
  keeps a copy of the slots' symbols), narrower payloads (the frontier's error saturated at 2^15,
  undecided parent symbols not stored, the next child held in the frontier), constant select indices
  in the sorter; the DP and LLR units' vector-count queues at their measured depths, packers and row
  setups that keep only what their row reads. Parts, measured: one level stage 79,499 cells (``make
  syn-lane-level SYN_LANE_HIER=1``, stage 6; 111,723 before the second attempt, 136,474 before the
  first), WC setup +70.6 ps; the DP unit 182,740 (``make syn-unit UNIT=vtm_dp_unit
  SYN_UNIT_HIER=1``, 238,846 before) with every queue at its measured depth, 201,356 with the two
  list queues given back their structural depths as integrated, WC +65.8 ps (:doc:`synthesis`,
  "Second area pass"); the LLR unit 238,839 (``make syn-unit UNIT=vtm_llr_unit SYN_UNIT_HIER=1``,
  before the level stage's second pass). Seven stages and the two units add up to about 1.0 million
  cells. What keeps the stage above its share (about 45,000): the sorter and the NC loop each hold a
  table of 18 slots of 162 bits, both needed at once (the loop works on one vector while the next
  one's first children arrive), with the loop table's three-source write per slot and a 162-bit read
  port for its head; in the DP unit the twelve ZF completions (75,062 cells) and the sorter
  (28,356), unchanged. Not tried: storing each parent's first child and its error instead of the
  Schnorr-Euchner frontier (about 40 bits per slot, a multiply in series with the replacement path),
  a ZF pool (by computation it needs 7 completions per cycle against 12 today, or a change of the
  specification's interval rule), one list shared by the sorter and the NC loop. The test-chip lane
  (K_MAX = 4, 64-QAM; ``make syn-unit UNIT=vtm_lane SYN_UNIT_PARAMS=...``) was not synthesized: its
  run waited for a synthesis slot and was withdrawn.
- Detection lane timing: the failing paths of ``make synth`` run 4 (-337.2 ps, 8,334 endpoints,
  from the LLR calculation's chunk counter through the issue and hand-over logic) are gone: in
  run 5 (RTL of ``dc8b713``, with the registered start, take and hand-over of ``vtm_llr_unit``)
  the lane's worst register-to-register setup is +163.6 ps at WC and +1,122.6 ps at BC, no failing
  endpoint (:doc:`synthesis`, "make synth"). The lane of the second area pass in run 6: +167.2 ps
  at WC, +1,117.9 ps at BC, no failing endpoint.
- Size of the block (not met): budget 3,000,000 cells (the architecture's area section). ``make
  synth`` run 7 (RTL of ``c64ae1c``): 4.60 million cells (6.15 million in run 5, 7.76 million in
  run 4), of which the four lanes 3.64 million (910,121 each, budget 500,000), the two QR engines
  455,680 (227,840 each, budget 130,000), the two rotation replays 252,380 (126,190 each in the
  hierarchical run; ``make syn-unit`` gives 114,269 with the shared micro-rotation module,
  budget 120,000), the two tile buffers 37,980 (18,990 each) and the distributor 33,544; 106 RAM
  macros (:doc:`synthesis`, "make synth"). The lanes are 79 % of the block.
- Top-level timing: ``make synth`` run 7 passes at both corners (worst setup +206.5 ps at WC,
  inside a QR engine), also when its database is timed again with the present constraints (no
  false path between the clocks but ``test_mode_i``'s into the APB flops' reset pins; every path
  between the clocks is one of the 86 bounded handshake paths). That second timing was run by
  hand as ``make synth``'s timing step runs it, not by the target itself. These figures are of
  the synthesized netlist before any buffering or sizing; no placement was run on the block.
  The recovery and removal check of ``test_mode_i``'s exception is made only after the clock
  tree: at the top it has not been run (no ``make pnr``), on the test design of ``make
  synth-cdc-selftest`` it passes.
- Unit synthesis (``make syn-unit``, :doc:`synthesis`, "Results"): the job manager, write DMA,
  tile buffer, distributor, rotation replay, debug unit, register file and APB crossing were
  synthesized again on the RTL of the start of this release's work; the read DMA and the output
  reorder rows are earlier figures. ``vtm_rz_dist`` failed at the slow corner (-78.0 ps, a
  port-to-port path from its tile-order input); with the RTL changed (a two-entry order queue)
  it meets 2 ns (+598.6 ps). The RTL of the QR engine, the distributor, the job manager's
  dispatcher and the debug unit changed after those runs; of this release's changes, the
  distributor, the DP unit, one level stage, the rotation replay and the LLR unit were
  synthesized again (:doc:`synthesis`, "Area work"), the job manager (bandwidth regulation), the
  debug unit (GATED and THROTTLED counters), the output reorder (lane entries), the QR engine
  (shared micro-rotation module) and the whole lane were not. ``make synth`` run 5 then
  synthesized every unit at the RTL of ``dc8b713`` (cells above); after it, the second area
  pass's tile buffer, distributor, replay, level stage, DP and LLR units, three QR processors
  and ``vtm_cg_ctrl`` were synthesized alone; the job manager with its dispatch fix, the capture
  block with its reset fix, the QR engine whole and the lane whole were not. ``make synth`` run
  6 synthesized every unit at the RTL of ``10d4e32`` (all of the above but the later changes:
  the shared micro-rotation module, whose replay and QR processors were synthesized alone, the
  tile buffer's write register and the distributor's send register, synthesized in runs 6b and
  6c, and the RAM wrapper's single body, which ``make syn-unit`` of the tile buffer and the
  distributor showed unchanged). ``make synth`` run 7 synthesized every unit at the RTL of
  ``c64ae1c``, all of the above included, with the memory check at 4,096 bits; ``make syn-unit``
  was not run on that RTL, and of the unit flows at the test chip's parameters only the job
  manager's layout (``make pnr-unit UNIT=vtm_job_mgr``) ran with that check.
- ``make synth`` (macro-cell top): run 7 is the latest (above; :doc:`synthesis`, "make synth");
  hold is reported, not checked, before the clock tree (-2.0 ps at BC into a RAM macro's
  write-data pin, from the QR engine's output register). ``make pnr`` (test-chip top through the
  layout flow) has not been run. Layout of units (``make pnr-unit``, :doc:`synthesis`, "Layout of
  units"): ``vtm_job_mgr`` routed and passes at both corners on the RTL of ``10d4e32``, and again
  with the same figures on the RTL of ``0c26799`` with the memory check at 4,096 bits (18,941
  cells, WC setup +431.3 ps, hold +82.7 ps WC and +37.4 ps BC, no router violation); ``vtm_rz_dist``
  at the test chip's parameters to the clock tree with 6 RAM macros (passes; not routed, and on
  the RTL before its send register); ``vtm_dbg`` to the clock tree (the flow's report: setup
  +529.9 ps, hold +23.7 ps), stopped in global routing, not routed. No routed unit has a RAM
  macro.
- Gate-level simulation: ``make netlist-qr`` (the QR unit tests on a Yosys gate netlist of the
  engine) and ``make netlist-lane`` (one lane test on a word-level netlist of the test-chip lane)
  pass (:doc:`synthesis`, "Netlist simulation"); the lane's gate netlist does not build in
  Verilator within the machine's memory, ``make netlist-qr-mod64`` has not been run, and none of
  these targets is part of ``make test``. The requirement's release checks on the test chip's
  synthesized netlist (one top-level test on it, and from X in Icarus out of reset with every
  control output known) have no make target and have never run: the test chip is not synthesized
  whole (:doc:`synthesis`). A reset-from-X check of one unit's netlist (``vtm_job_mgr``,
  synthesized and routed, in Icarus with the platform's cell models) was run outside the project
  and passed; it is not committed.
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
- Code coverage (target 90 % of lines and 90 % of branches in every unit of ``rtl/``; method,
  exclusions and the per-unit table in :doc:`testplan`, "Code coverage"): met. Measured on the
  RTL of ``10d4e32`` (``make coverage-report``, exit status 0, 263 data files): ``make
  coverage-part COV_PART=units`` (206 tests, all passed), then every top-level run of both
  configurations on the two coverage simulators (32 macro-cell and 28 test-chip runs, all passed
  but the listed ``top_throughput``, which writes no data), then ``make coverage-part
  COV_PART=top`` on the same simulators (34 passed, the same report line for line). Every unit
  is at or above 98.6 % of lines and 96.5 % of branches after the exclusions (qr the lowest);
  no file is without data. ``make coverage`` in one call was not run (its two parts were). The
  later changes (the shared micro-rotation module, the tile buffer's write register, the RAM
  wrapper and the DP include file) were not measured; ``vtm_qr_mrot`` alone is at 92.3 % of
  lines and 80.0 % of branches on that RTL (its Householder 3D code is not used by any
  instance: the engine's 3D stage is ``vtm_qr_mrot3s``), not excluded. Misses that remain:

  * ``vtm_dbg_trace``: the saturation of TRACE_DROPPED (one conditional arm), reached only by
    ``tb_dbg_trace_sat``, which is not in ``make test`` (17.8 million cycles).
  * Arms that end in a ``return`` inside a function, which Verilator 5.052 never counts (a
    15-line example: an arm taken 24 of 82 calls counted 0). Their counts derived from the
    function's block count minus its fall-through count, on the same data:
    ``vtm_qr_out_stage`` ``pair_last`` 984,664 of 1,106,739 calls; ``sat_rz`` 132 of 153,816
    calls saturated and ``conv_z`` 1,525 of 322,552 (high and low together: which bound is
    not separable, so either may be untaken); ``vtm_qr_pkg`` ``qr_sat_w`` in range 16,778,475
    of 16,833,361; ``vtm_rep_pkg`` ``rep_re_step`` 89,852,871 of 100,423,797; ``rep_conv_z``
    12,905 of 3,057,246 saturated (high and low together); ``vtm_qr_pkg`` ``qr_pass_in_stage``
    0 of its run-time calls (the function's other points count; not examined further); ``vtm_kb_fc``
    ``sat_inc_u``: all three arms end in a return, none is counted or derivable (3,853,547
    calls). ``tb_qr_pkg_fn`` and ``tb_rep_pkg_fn`` take every arm of ``qr_sat_w`` and
    ``rep_conv_z`` and check them against the reference model; the module-internal functions
    (``sat_rz``, ``conv_z``, ``sat_inc_u``) have no such test.

  Lines are source lines that carry a Verilator point, so a fault in a continuous assignment
  without a conditional operator is not measured by these figures. The functional-coverage
  bins listed below as not hit have tests written for them (below), run on the test chip only
  so far.
- Formal: ``make formal`` (in ``.ci/run`` beside lint and elab, its exit status counts) proves
  the common cells (FIFO, round-robin and weighted round-robin arbiters, credit counter,
  crossing handshake, skid buffer, pipeline register, synchronisers) and, above them, the output
  reorder (``make formal-reorder``), the distributor's credits (``make formal-dist``) and the ring
  controller's state table (``make formal-ring``), each by k-induction. The write DMA's response
  counting (``make formal-wrdma``) is a bounded check of 14 cycles from reset, not a proof: the
  check's model (the whole write DMA at 64-bit data with an AXI environment model) did not
  finish step 15 within 800 s of the solver, and the first retire of the tracked vector is
  reachable at step 13, so the check covers one vector's path from the reorder to its retire;
  no induction invariants were written for it. SymbiYosys did not exit on a failing proof when
  several tasks ran in parallel (``make -j``, ``sby -j``); each formal target therefore runs sby
  under a wall-clock limit of 900 s, which fails the target. The
  covergroups of the top-level environment are reported by ``make dv-top-coverage``; after a
  whole ``make test`` (clean clone of a3db43e) every ring state is hit (6 of 6: idle, running,
  draining, aborting, stopped, halted) and NT x constellation x K 256 of 256 bins; not hit:
  20 of the 48 ring x state bins (draining, aborting and halted are seen on few rings), the G
  bin of 65 to 4,095 subcarriers, 6 of the 16 H/y offset pairs, an interrupt enable of 0 and
  its two crosses, one of the 12 error kind x response pairs. Written for them, in ``TESTS``
  (``dv/mk/dv_top_cov.mk``): ``top_ring_states`` (every ring state on every ring),
  ``top_hy_offsets`` (every H/y offset pair in a beat, one aligned and the other not, which
  the random placement never gives), ``top_replay_g_mid`` (G = 65 to 4,095) and
  ``top_irq_mask`` (interrupt events with IRQ_ENABLE 0; the register driver's checkpoint now
  samples each set status bit with its enable, where before the interrupt bins were sampled
  only with an output high, which an enable of 0 cannot give). Run on the test chip only (the
  macro-cell simulator could not be built in the time: the top-level build lock was held by
  other builds): all four pass (2, 1, 6 and 3 s), and ``make dv-top-coverage`` on the data of
  the first three (their make targets' runs) hits the G bin of 65 to 4,095, the four
  interrupt x enable bins and the test chip's four offset pairs; ``top_ring_states`` on the
  test chip hits all six states on both of its rings. On a copy whose interrupt outputs
  ignore IRQ_ENABLE, ``top_irq_mask`` fails at cycle 1,695 on the bound checker
  ``vtm_regs_chk`` (``a_irq_follow``), before its own checks; no break was run for the other
  three. Not run: ``top_ring_states`` and
  ``top_hy_offsets`` on the macro cell, which the 20 ring x state bins of rings 2 to 7 and
  the 6 offset pairs need (16-byte beats). The error pair bad descriptor x DECERR has no event
  in the specification (a bad descriptor reads and writes nothing; the tests sample it with
  SLVERR by convention) and stays unhit; excluding it from the cross is not done.
- Planted-bug runs were made once each on copies of the design (wrong LLR bit, dropped AXI beat,
  late interrupt at the top; wrong LLR bit, reversed tie order, dropped credit in the lane;
  wrong CORDIC direction, wrong normalisation constant, dropped record flag, dropped tile-buffer
  beat in the QR and tile-buffer tests; in ``vtm_fifo`` a one-entry ready that ignores
  ``out_ready_i``, caught by ``make run-common_fifo_d1`` (bound checker) and by the proof of
  ``make formal-fifo``; the distributor's R store also written by single-tile groups, at the top,
  caught by ``top_replay_random`` through the LLRs), and each was caught; they are not kept as a
  make target.

- CI time: the aim is ten minutes and the target of the build work was ``.ci/run`` within 12 minutes
  on 8 cores and within 45 on 2. Latest figures: on 8 cores 1,272 s (21 minutes, green, 248 passed
  and the listed ``top_throughput``) on a clean clone of b58a136 with an empty HOME, a unit layout
  beside it; on 2 cores 2,743 s (46 minutes, green, 207
  passed and the 3 failures listed then) on a clean clone of dc8b713 with an empty HOME, ``taskset
  -c 0,1``, the other six cores busy with ``make synth``, unit syntheses and simulations (load 18 to
  27). The 2-core run is within the aim of 60 minutes and the 120-minute limit of one CI run, above
  the 45-minute target; its suite had 210 tests, 29 fewer than cb643bc's, which was not run on 2
  cores. Earlier figures are in the README's build section. Both build-work targets are missed (two
  attempts made). What bounds the run: on 2 cores the CPU time of all checks together (about 5,200
  CPU seconds in the dc8b713 run: ``make test`` 4,509 with the macro-cell simulator build 1,083,
  ``make lint`` 256, ``make elab`` 355, ``make formal`` 137); on 8 cores the
  macro-cell build (710 s at -j 8 in the cb643bc run; Verilator writes the four lanes' code once per
  lane because it is scheduled per instance) followed by the longest top-level tests. The lane could
  not be verilated as a hierarchical block (Verilator refuses ``--lib-create`` with ``--timing``
  when the testbench packages have delays). ``make elab`` checks each distinct module of
  ``vtm_top_macro`` once (1,375 instance modules merged into 327).

Verification not written
------------------------

- Checkers with limits (:doc:`testplan`): the level stage's DP-store assertion that no slot is
  loaded while held (``a_no_write_held``) is never reached by a lane test (a copy without the
  store's free check passes twelve lane runs), and ``a_occ_load``, ``a_abort_free``,
  ``a_send_counted`` were not shown failing on a broken copy; the replay's and the distributor's
  held-entry assertions (``a_rec_held``, ``a_r_held``) see only vectors already inside the unit,
  and the record entries' one-bit generation lets a late vector match a newer group of the same
  entry (in ``top_replay_random`` only the job manager's side caught such a slip). The level
  stage's, sorter's and NC loop's checkers are bound only in the lane testbench, not in the
  top-level builds. ``make lint-binds`` covers the simulator builds of ``make test`` and the proof
  files, not the netlist and coverage builds.
- Unit tests: the register file with the APB crossing, the job manager, the read DMA, the write DMA,
  the output reorder and the distributor have unit tests now (``tb_regs_*``, ``tb_jobmgr_*``,
  ``tb_rddma_*``, ``tb_wrdma_*``, ``tb_reorder_*``, ``tb_dist_*``), with these limits: no reset
  under traffic in the write DMA, distributor and job manager tests; the job manager's share of
  tiles between rings is checked exactly only for single-tile groups (a tile that waits for a record
  entry may lose its turn, and no share is specified then), the lowest free tile slot and
  record-entry exhaustion are not targeted, errors while ABORTING are not sent, and the register
  driver does not emulate PSTRB; transfers after a reset of one domain alone are not checked (that
  reset is not supported, :doc:`integration`); the debug window above 0x400 is checked for
  forwarding only; the read DMA's beat order across descriptors of one ring and the data on invalid
  lanes are not compared; the write DMA's AXI attributes change per seed, not during a run; the
  distributor's stimulus lets TILE_Y vectors arrive before their group's TILE_H vectors, which the
  replay cannot produce.
- The top-level tests read internal handshakes through bound probe modules
  (``dv/tb/vtm_probe_bind.sv``): ``vtm_top_probe`` connects to wires of ``vtm_top`` by name, so
  renaming those wires breaks the build of the testbench; the replay probes connect to ports of
  ``vtm_rz_dist`` and ``vtm_job_mgr``. The abort tests check the aborted ring themselves,
  because the system model has no abort.
- Mutation survivor ``ln05``: run again because its line moved, it survives its row's
  ``tb_lane_dp_hold`` and also ``tb_lane_interval``, ``tb_lane_latency`` and
  ``tb_lane_pressure``; no test written for it and not shown equivalent (:doc:`testplan`,
  "Mutation run"). ``di02`` (the distributor's lane choice) is killed by the new
  ``tb_dist_lanes``, which checks every vector's lane against the model; ``ro02`` is killed by
  ``tb_reorder_random`` (with one lane, ``tb_reorder_tc_random``, the fault changes nothing).
- Ring starts: the ring controller's state-table properties (``vtm_ring_ctrl_fv``, proved by
  ``make formal-ring``) are bound in the job manager's unit testbench only; at the top level the
  assumption that the first cycle is in reset fails at time 0 (a unit's reset comes from the
  reset synchroniser's flop), so the top-level builds check ring starts by ``vtm_job_mgr_chk``'s
  ``a_start_alone`` and ``a_start_only`` instead. The proof assumes the register file's start
  rule (``m_start_alone``), which ``vtm_regs_chk`` asserts in simulation and no proof covers.
- An abort whose write reaches a DRAINING ring after the status writes of both its active jobs
  were issued ends STOPPED with ERR_CODE ST_ABORTED and JOB_ERR while both jobs report ST_OK
  (``top_ring_ctrl_race``, case b: every abort that took effect in its sweep). The ring state
  table says that each active job completes with ST_ABORTED and does not say what a job whose
  status write is already in flight reports; the test accepts ST_OK or ST_ABORTED per job.
- Dispatcher tests: ``tb_jobmgr_recwait``'s own bound monitor was not shown failing on a broken
  copy; a copy of the dispatcher that takes a tile outside the turns while the granted ring's
  tile cannot go passes ``tb_jobmgr_starve``, ``tb_jobmgr_wrr`` and ``tb_jobmgr_recwait`` in both
  parameter sets (no test makes that case happen). ``top_disp_rec_wait``'s macro-cell phase with
  1-cycle memory alone does not reach the old checker's false stop (the count stops at the
  bound); its 40-cycle phase and the test chip do.
- A top-level run with Verilator's error limit raised (``+verilator+error+limit+N``) does not
  stop on an assertion failure and can end "TEST PASSED" with exit status 0: the environment does
  not count assertion failures itself. No make target sets that option.
- ``make synth-cdc-selftest`` plants unsynchronised paths in a small test design under the top's
  port names, not in the block's netlist; a unit run of ``vtm_apb_cdc`` (``syn/unit.sdc``) does
  not time the crossing (its APB side has no clock there).
- Only one seed per test runs in ``make test``.
