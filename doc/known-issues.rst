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
  (seed 205, unit level): 173 cycles for an isolated 4 x 4 tile with four y, up to 194 cycles in
  a back-to-back stream of such tiles at one tile every 39.00 cycles. Both are within the
  targets (200 cycles, 40 cycles) with a margin of 6 cycles and 1 cycle.
- The detection lane's latency exceeds the target at 4 x 4 64-QAM, K = 4 (see "Tests defined
  but not in the suite").

Specification and package
-------------------------

No disagreement between this specification and ``vtm_pkg`` is recorded. (``vtm_retire_t``
carries the AWADDR of the failing write burst, so ERR_ADDR after ST_WR_ERR is the address the
register map gives.)

Tests that fail
---------------

``dv/known_failures.txt`` lists no test today: every test in ``TESTS`` is expected to pass.

Tests defined but not in the suite
----------------------------------

These tests have make targets but are not in ``TESTS`` (so ``make test`` does not run them):

- ``tb_lane_latency`` and ``tb_lane_tc_latency`` (``dv/mk/tb_lane.mk``): fail. The lane latency,
  input FIFO pop to ``lane_rob_valid_o`` with no back-pressure, is above the target
  2 NT (I + 6) + (I - 1) + 20 of ``spec/detect`` for 4 x 4 64-QAM at K = 4 (target 103 cycles,
  measured 102 to 107 on the last runs); the other measured sizes meet it.
- ``tb_lane_interval`` and ``tb_lane_tc_interval``: fail. At I = 4 some sizes (NT = 3 16-QAM
  K = 4, and NT = 4 QPSK K = 4 in the test-chip set) take slightly more than 4 cycles per vector
  in steady state (127 to 128 cycles for 31 intervals, 124 + 2 allowed).
- ``tb_lane`` (every lane test on one seed, for interactive use): includes the two failing ones.
- The top-level tests of ``dv/mk/dv_top.mk`` and ``dv/mk/dv_top_perf.mk`` (``top_*``): not in
  ``TESTS`` until the design file list ``rtl/vtm.f`` names ``rtl/top/top.f`` (the fragment's own
  rule); they are run with ``make run-<test>`` or ``make dv-top-tests``. Their results are not
  recorded in this specification yet.

Verification not written
------------------------

- Unit tests of the register file, the APB crossing, the job manager, the read DMA, the write
  DMA, the output reorder and the distributor: none exists; these units are tested only through
  the top-level tests (:doc:`testplan`).
- Performance targets: the top-level tests ``top_throughput``, ``top_qr_interval`` and
  ``top_latency`` exist; no result of theirs is recorded here yet (:doc:`performance`).
