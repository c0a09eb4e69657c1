Known issues
============

Features not built, limits of what is built, tests that fail and targets not met, each with its
reason. The section "Tests that fail" lists the same tests as ``dv/known_failures.txt``.

Features not built
------------------

- Rotation replay (``vtm_rot_replay``, :doc:`units/vtm_rot_replay`): descriptors with G above
  Y_PER_TILE (4) are rejected with ST_BAD_DESC (validation rule 10 of :doc:`descriptor`),
  because without the replay every group must fit in one tile of H and at most four y vectors.
  The QR engines have their direction-record port; ``vtm_top`` ties its ready to 1 and leaves the
  records unread (with G <= 4 every tile is the last of its group, so no record is emitted). The
  tile buffer has no y-only tile kind and no port toward a replay unit. The throughput target of
  :doc:`performance` (G = 12) cannot be run, and with G <= 4 every four vectors take one QR
  engine tile: for 4 x 4 sizes the two engines of the macro-cell configuration allow at most one
  vector every 5 cycles (design figure, from one tile per 40 cycles per engine), against the
  target of one every 2.5 cycles.
- Debug unit (``vtm_dbg``, :doc:`units/vtm_dbg`): none of its functions is built.

  - Performance counters: the window 0x400 - 0x7FF answers PSLVERR, IRQ_STATUS.CNT_OVF stays 0
    and ``irq_cnt_ovf_o`` stays low.
  - Trace: the window 0x800 - 0xBFF answers PSLVERR, IRQ_STATUS.TRACE_FULL stays 0 and
    ``irq_trace_full_o`` stays low.
  - Capture: the window 0xC00 - 0xFFF answers PSLVERR and descriptor flag 2 has no effect (the
    flag travels in the tile header and the vector tag; the lane's survivor-list output is left
    unused in ``vtm_lane``).

- Single-step is built (ring CTRL bits 3 and 4, descriptor flag 3, the tile generator's one-tile
  credit per STEP write) but no test exercises it yet; the random top-level jobs keep flag 3 at
  0, because a job with flag 3 set waits for STEP writes that those tests do not make.

Limits of the design as built
-----------------------------

- One status write per ring in flight: a ring completes its jobs in ring order and starts the
  status write of the next job only after the B response of the previous one has returned
  (``vtm_ring_ctrl``, completion states request, acknowledge, finish). A ring fed with tiny jobs
  that all ask for status write-back therefore completes at most one job per status-write round
  trip through the interconnect. Other rings are not held up (``vtm_status_arb`` takes one
  request per cycle from any ring).
- ``vtm_fifo`` with DEPTH = 1 moves one entry every two cycles, because its ``in_ready_o`` does
  not depend on ``out_ready_i`` (stated in its header); only DEPTH >= 2 gives one transfer per
  cycle. An instance with one entry is therefore only right where one item every two cycles or
  fewer passes (for example the DP context FIFO of a lane level stage, one entry per vector).
- DP-bound sizes: for the combinations of NT, constellation and K that the detection chapter
  lists (section "Interval and latency contract" of ``spec/detect``) a vector with a long
  chosen-DP list holds a lane stage for up to ceil(W / 2) cycles instead of I. Among them is
  4 x 4 16-QAM at K = 3 and 4 (W = 12: up to 6 cycles instead of 4). How often a vector of such
  a size exceeds 2 I has not been measured by any make target. 4 x 4 64-QAM at K = 10, the size
  of the throughput target, is not DP-bound.
- QR engine latency: the specification's schedule estimate was about 181 cycles from the first
  input element to the first output vector (4 x 4, four y). Measured by ``make run-tb_qr_perf``
  (seed 205, unit level): 175 cycles for an isolated 4 x 4 tile with four y, up to 196 cycles in
  a back-to-back stream of such tiles (mean interval 39.33 cycles). Both are within the targets
  (200 cycles, 40 cycles), with 4 cycles of latency margin. The engine admits a full-size tile at
  most every 39 cycles (a fixed spacing in ``vtm_qr_global_ctrl``) so that a stream does not
  queue inside it.
- QR engine size: ``make syn-qr`` counts 389,903 cells for one engine, because every word of the
  stage register banks is a flop; the macro-cell configuration has two engines.
- Detection lane latency margin: the level pipeline takes exactly K + 6 cycles per level; at
  4 x 4 64-QAM K = 4 the lane has no margin against its latency target (see the failing tests).
  The last-level and LLR unit takes about 3K + 15 cycles, above its share 2K + 25 of the
  specification's lane formula for K above 10, because the 2K - 1 last-level announcements start
  only when all K parents are sorted; the whole-lane targets of the measured large sizes are met.

Specification and package
-------------------------

No disagreement between this specification and ``vtm_pkg`` is recorded. (``vtm_retire_t``
carries the AWADDR of the failing write burst, so ERR_ADDR after ST_WR_ERR is the address the
register map gives.)

Tests that fail
---------------

These tests are in ``make test`` and fail; ``dv/known_failures.txt`` lists the same, so CI
reports them without failing. Figures from ``make test`` on a clean clone.

- ``tb_lane_latency`` (seed 107): lane latency, input FIFO pop to output with no back-pressure,
  at 4 x 4 64-QAM K = 4 (a DP-bound size) 102 to 104 cycles against the target
  2 NT (I + 6) + (I - 1) + 20 = 103 of ``spec/detect``. Best figure 104 for the worst vector.
  Every other measured size meets its target (4 x 4 64-QAM K = 10: 143 to 144 of 157;
  4 x 4 256-QAM K = 16: 199 of 211).
- ``tb_lane_interval`` (seed 103): NT = 3 16-QAM K = 5 takes 158 cycles for 31 vectors against
  31 x 5 + 2 = 157.
- ``tb_lane_tc_interval`` (test-chip set, input FIFO depth 1, seed 203): NT = 3 16-QAM K = 4
  takes 128 cycles for 31 vectors against 31 x 4 + 2 = 126. The same size meets its interval in
  the macro-cell set (input FIFO depth 2); the cause is not established.
- ``top_throughput`` (seed 111): the specified job (4 x 4 64-QAM K = 10, 4,096 vectors, 12
  subcarriers per H) completes bit-exact, but the lanes take one vector every 3.257 cycles
  (target 2.5). Read utilisation 53.4 % and write 60.0 % at the target rate are below their
  targets (60 %, 75 %). At most 6 of the 8 record entries of an engine are in use during the
  job; the design estimate of :doc:`performance` ("Replay path: design figures") puts the limit
  at the eight tile slots per engine (about 3.0 cycles per vector). These figures are from
  SLOTS = 8 and a four-tile QR queue in the distributor; the present RTL (SLOTS = 12, six-tile
  queue) has not been measured yet. Even with no stall after the first group, the lanes wait
  about 120 cycles for the first group's TILE_Y vectors (the replay's latency after the
  record), which by the estimate of :doc:`performance` ("Start of a job") leaves the figure
  near 2.53 over this job.

- ``top_qr_interval`` (seed 112): with the rotation replay in the design, four 4 x 3 tiles of
  a G = 4 job are kept waiting by their QR engine (first element valid, engine not ready) and
  taken 42, 42, 47 and 47 cycles after the engine's previous tile (target 40): engine 0 tile
  offered at cycle 4050, taken at 4063; engine 1 offered 4055, taken 4068; engine 0 offered
  4092, taken 4110; engine 1 offered 4097, taken 4115. Every H-in to R-out latency is within
  200 cycles (at most 195), and the G = 12 job's TILE_H tiles meet the interval. The cause (the
  engine's admission of a 4 x 3 tile) is not established. The engines' outputs waited 37 and
  26 cycles for the distributor in that run; the estimate of :doc:`performance` ("Distributor
  queues") attributes this to the four-tile QR queue filling behind the G = 12 job's TILE_Y
  tiles. The queue is now six tiles; the test has not been run with it yet.

``tb_lane`` (every lane test on one seed, for interactive use) is not in ``make test``.

Targets not met and checks not run
----------------------------------

- Throughput target: see ``top_throughput`` above.
- QR engine interval with the replay running: see ``top_qr_interval`` above.
- ``make syn-lane-llr`` (the lane's last-level and LLR unit alone, asap7, 2 ns, before
  placement): run twice; worst slow-corner setup slack -204.4 ps on the first run and -29.5 ps on
  the second (final RTL), from the input ``lvl_llr_kb_i`` into the first-child block's first
  register (``u_fc.s1_q`` of ``vtm_kb_fc``), with the 30 % port budget of ``syn/lane``. Not fixed.
  ``make syn-lane-level`` meets 2 ns (+34.1 ps), on the RTL before its last edit (a logically
  equal pass condition, not synthesized again).
- ``make syn-unit`` figures of ``doc/synthesis.rst`` predate the last changes of the job manager
  and the write DMA; the DP unit and the whole lane were not synthesized.
- ``make synth`` (macro-cell top) and ``make pnr`` (test-chip top through the layout flow) have
  not been run; the gate-level simulation of a synthesized netlist has not been run.
- CI time: ``make test`` took about 18 minutes on a clean clone on an 8-core machine (four large
  simulator builds: the lane testbench in two parameter sets and the top level in both
  configurations), and ``make elab`` needs about 9 GB of memory for ``vtm_top_macro``; the
  requirements aim at ten minutes.
- Coverage (90 % of lines and branches), the mutation run (30 planted faults drawn with shuf) and
  formal proofs beyond the FIFO, round-robin arbiter and credit counter are not set up. The
  covergroups of the top-level environment are reported by ``make dv-top-coverage`` and are
  partly hit (NT x constellation x K 109 of 256 bins; ring states idle, draining and aborting
  never seen).
- Planted-bug runs were made once each on copies of the design (wrong LLR bit, dropped AXI beat,
  late interrupt at the top; wrong LLR bit, reversed tie order, dropped credit in the lane;
  wrong CORDIC direction, wrong normalisation constant, dropped record flag, dropped tile-buffer
  beat in the QR and tile-buffer tests; the distributor's R store also written by single-tile
  groups, at the top, caught by ``top_replay_random`` through the LLRs), and each
  was caught; they are not kept as a make target.

Verification not written
------------------------

- Unit tests of the register file, the APB crossing, the job manager, the read DMA, the write
  DMA, the output reorder and the distributor: none exists; these units are tested only through
  the top-level tests (:doc:`testplan`).
- Single-step: built, not tested (above).
- The tile buffer's y port toward the rotation replay is not built, so it is not tested.
- The top-level tests read internal handshakes through bound probe modules
  (``dv/tb/vtm_probe_bind.sv``): ``vtm_top_probe`` connects to wires of ``vtm_top`` by name, so
  renaming those wires breaks the build of the testbench; the replay probes connect to ports of
  ``vtm_rz_dist`` and ``vtm_job_mgr``. The abort tests check the aborted ring themselves,
  because the system model has no abort.
- Only one seed per test runs in ``make test``.
