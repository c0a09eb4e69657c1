Test plan
=========

Method
------

Expected values come from the bit-true reference model (``dv/model``), written from this
specification, or from an independent implementation; never from the design. Tests are
self-checking, run by ``make run-<test>``, print ``TEST PASSED`` or ``TEST FAILED`` and exit
non-zero on failure; the simulator's own exit status counts, so an assertion that stops the run
fails the test. Random tests run on fixed seeds (given in the make fragment of each test) and
from a random initial state (``+verilator+rand+reset+2``). The bound checkers of the units under
test are compiled into every simulation test. The top-level tests collect covergroups, reported
by ``make dv-top-coverage``.

``make test`` runs every test in ``TESTS`` (the fragments ``dv/mk/*.mk`` add them), with the
known-failures list ``dv/known_failures.txt``. Status words below:

in the suite
   the test is in ``TESTS``; its fragment adds it because it passes against the RTL, and a
   failure fails ``make test``;
defined
   the make target exists but the test is not in ``TESTS`` (reason given; :doc:`known-issues`);
planned
   not written.

This page lists what exists; it does not record results. Results of runs are in the unit pages
and in :doc:`known-issues`.

Tests that exist
----------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Tests (``make run-<test>``)
     - What they check
     - Status
   * - ``common_fifo_d1``, ``_d2``, ``_d5``, ``common_fifo_ram_d5``, ``_d6``, ``_d8``,
       ``_d24``, ``common_skid``, ``common_pipe_reg``,
       ``common_rr_arb_n1``, ``_n5``, ``common_wrr_arb_n3``, ``_n4``,
       ``common_credit_cnt_m4``, ``_m5``, ``common_cdc_slow_dst``, ``common_cdc_fast_dst``,
       ``common_sync_2ff``, ``common_rst_sync``, ``common_ram_1p``, ``common_ram_1r1w``,
       ``common_ram_1r1w_wm_d48``, ``_d7``, ``common_clk_gate`` (``dv/mk/common.mk``,
       ``dv/tests/common``)
     - each ``rtl/common`` cell against a behavioural model in its testbench, at the parameter
       values in the test name, with the cell's bound checker
     - in the suite
   * - ``make formal`` (``formal-fifo``, ``formal-rr``, ``formal-credit``; ``dv/formal``)
     - SymbiYosys proofs (prove mode) of ``vtm_fifo`` (depths 1, 2, 4, 5), ``vtm_rr_arb``
       (2, 4, 5 requesters) and ``vtm_credit_cnt`` (maxima 4, 5)
     - separate target, not in ``TESTS``
   * - ``make formal-cells`` (also run by ``make formal``; ``dv/mk/formal_cells.mk``,
       ``dv/formal``)
     - SymbiYosys proofs (prove mode, k-induction) with covers: ``vtm_cdc_handshake``
       (multiclock, both clocks free: each take delivered once, unchanged, in order, source busy
       until delivered, latency in clock edges), ``vtm_skid`` and ``vtm_pipe_reg`` (valid/ready
       rules, no loss, duplication or reordering, full rate), ``vtm_wrr_arb`` (3, 4 and 8
       requesters, free and fixed weights: grant rules, a turn model from the cell's header, one
       turn per other requester while one waits, the header's no-starvation bound; the
       sum-of-weights wait bound for 3 and 4 requesters only, at 8 it did not finish in 170 s),
       ``vtm_sync_2ff`` and ``vtm_rst_sync`` (multiclock: asynchronous reset, two-edge latency and
       release, test-mode bypass). Zero-delay model: metastability is not modelled
     - separate target, not in ``TESTS``
   * - ``make formal-units`` (also run by ``make formal``, which ``.ci/run`` runs;
       ``dv/mk/formal_units.mk``, ``dv/formal``)
     - ``formal-reorder``: ``vtm_out_reorder`` (two lanes, four slots; k-induction with its
       invariants): in-order retire with data, a killed vector retires with its flag, a freed
       slot held an accepted vector, bounded wait of the next vector, an empty lane entry
       accepts, the grant rules over the lane entries. ``formal-dist``: ``vtm_rz_dist`` (one
       engine, two lanes of two credits, four reorder slots; k-induction): no vector to a lane
       without a credit, lane and reorder credits conserved, one lane per cycle.
       ``formal-ring``: ``vtm_ring_ctrl`` (k-induction): every state change a row of the ring
       state table, ABORTING and DRAINING end once nothing is in flight, no fetch or start
       outside RUNNING, busy contexts killed while ABORTING; the same module is bound in the job
       manager's unit testbench, not in the top-level one (its assumption that the first cycle is
       in reset fails at time 0 there, where a unit's reset comes from the reset synchroniser's
       flop; the top-level builds run ``vtm_job_mgr_chk``'s start assertions instead).
       ``formal-wrdma``: ``vtm_wr_dma`` at 64-bit data, a bounded check of 14 cycles from reset
       (not a proof; :doc:`known-issues`): W after AW,
       WLAST on the burst's last beat, no AW on an outstanding ID, a vector retired only after
       the B of the burst with its last byte. Each target has a cover task; an undecided or
       timed-out task fails the target
     - in CI through ``make formal``, not in ``TESTS``
   * - ``make coverage`` (``dv/mk/coverage.mk``, ``dv/scripts/vtm_cov.py``,
       ``dv/coverage/exclusions.tsv``), ``coverage_selftest``
     - every simulator of ``make test`` built with Verilator's line and branch points
       (``COVERAGE=1``), the suite run on them, the data merged by ``verilator_coverage`` and
       the points summed per unit of ``rtl/`` over all tests and instances (definitions below,
       "Code coverage"); fails below 90 % of lines or of branches in a unit, on a unit or file
       without data, on an unreadable data file, on an exclusion that names no point or a
       point that counted. ``coverage_selftest``: each of these failures on a made-up tree.
       Figures below
     - ``make coverage``: separate target, not in CI; ``coverage_selftest``: in the suite
   * - ``tb_qr_pkg_fn``, ``tb_rep_pkg_fn`` (``dv/mk/tb_pkg_fn.mk``, ``dv/tests/qr``,
       ``dv/tests/replay``)
     - ``vtm_qr_pkg::qr_sat_w`` over all 2^24 CORDIC words and ``vtm_rep_pkg::rep_conv_z``
       over all 2^22 working words against the QR reference model's ``sat`` and ``z_out``
       (DPI); every arm (both saturations, in range) must be taken. Breaks caught, each on a
       copy: the saturation guard one bit short (``qr_sat_w``), the rounding bit dropped
       (``rep_conv_z``)
     - in the suite
   * - ``make mutants`` (``dv/mk/mutants.mk``, ``dv/scripts/vtm_mutants.py``,
       ``dv/mutants/vtm_mutants.tsv``)
     - 30 faults drawn with ``shuf`` from a fixed seed out of the fault table (deliberate test
       bugs), each applied to a copy of the tree in its own build folder and run against the
       tests its row names; killed only by a failing simulation (a check, an assertion or the
       cycle watchdog), never by a build error or a wall-clock time-out. Results below
       ("Mutation run")
     - separate target, not in CI
   * - ``model_qr`` (``dv/mk/model_qr.mk``)
     - the QR reference model against an independent NumPy check (``dv/model/tests/check_qr.py``)
     - in the suite
   * - ``model_ord`` (``dv/mk/model_ord.mk``)
     - the column ordering of the next release in the model (``dv/model/tests/check_ord.py``):
       the permutation computed in Python from the specification, the ordered R and z against
       NumPy's QR of the permuted H within check_qr's bounds, the LLR layout through the
       job-level model against an unordered detection of the permuted problem, and the
       descriptor bit's validation; not a test of the RTL (the feature is not built)
     - in the suite
   * - ``model_det`` (``dv/mk/model_det.mk``)
     - the detection reference model: exhaustive sizes against a NumPy max-log search, random
       vectors against structural facts, and a second, independent Python implementation of
       ``spec/detect`` (``dv/model/tests/check_det.py``): LLRs, survivors, counters, and the
       lists of every level that ``vtm_model_detect_levels`` returns (K_l, DP_l, the last-level
       expansion)
     - in the suite
   * - ``sw_driver`` (``dv/mk/sw.mk``)
     - ``sw/vtm_regs.h`` value by value against ``rtl/pkg/vtm_pkg.sv``; the driver compiled with
       ``-Wall -Wextra -Werror -Wpedantic`` and run against a C model of the register block
       written from :doc:`registers` (no RTL involved)
     - in the suite
   * - ``tb_tilebuf``, ``tb_tilebuf_perf``, ``tb_tilebuf_reset``, ``tb_tilebuf_y``,
       ``tb_tilebuf_y_reset`` and the same five with ``_dw64`` (``dv/mk/tb_qr.mk``,
       ``dv/tests/tilebuf``)
     - the tile buffer at AXI_DW 128 and 64: element stream against a model of the input
       schedule written from the specification, every size, aligned and unaligned beats, beats
       in any order, error beats, back-pressure; latency and interval; reset under traffic.
       ``_y`` and ``_y_reset``: TILE_Y tiles mixed with TILE_H tiles in random order, every y
       vector at the replay port against the model of the slot layout (y[i] of slot element
       TB_Y_OFFSET + k * NR + i, zero above NR), tiles of one kind in command order, a TILE_Y
       tile not ahead of an older TILE_H tile, one slot-free pulse per tile; every size of both
       kinds, y as one run and per vector, stalls on each port alone, commands and beats up to
       80 cycles apart, back-to-back streams; ``_y_reset`` the same cut by resets under traffic
     - in the suite
   * - ``tb_qr_directed``, ``tb_qr_random``, ``tb_qr_stall``, ``tb_qr_corner``, ``tb_qr_perf``,
       ``tb_qr_reset`` (MOD_MAX 256-QAM) and ``tb_qr_mod64``, ``tb_qr_directed_mod64``,
       ``tb_qr_stall_mod64``, ``tb_qr_corner_mod64``, ``tb_qr_perf_mod64``,
       ``tb_qr_reset_mod64`` (64-QAM, as in the test chip) (``dv/tests/qr``)
     - R, z and the direction record bit for bit against ``vtm_model_qr``: directed and random
       tiles of every NR x NT and y count, stalls on both outputs, zero and rank-deficient
       columns reaching vectoring, 40-cycle interval and 200-cycle latency, reset under traffic
     - in the suite
   * - ``tb_lane_sizes``, ``tb_lane_streams``, ``tb_lane_corners``, ``tb_lane_ties``,
       ``tb_lane_pressure``, ``tb_lane_sorter_full`` and ``tb_lane_tc_`` of each
       (``dv/mk/tb_lane.mk``, ``dv/tests/lane``)
     - one lane (macro-cell set K_MAX 16, 256-QAM; test-chip set K_MAX 4, 64-QAM) against
       ``vtm_model_detect``: LLRs, counters, survivor list and tag; every NT x constellation x K,
       size changes back to back, zero and tiny diagonals, equal-PED constructions (ties
       counted), output back-pressure, kills; the largest K and constellation streamed while
       the output stalls for 200 to 400 cycles at a time (``sorter_full``: the level sorters'
       lists fill while the next vector's first children are offered); every bound checker of
       the lane
     - in the suite
   * - ``tb_lane_interval``, ``tb_lane_latency``, ``tb_lane_tc_interval``,
       ``tb_lane_tc_latency``; ``tb_lane`` (all lane tests on one seed)
     - the lane's interval and latency against the contract of ``spec/detect``
     - in the suite; ``tb_lane`` by name only
   * - Path check of every lane test: ``tb_lane_sizes``, ``_streams``, ``_interval``,
       ``_corners``, ``_ties``, ``_pressure``, ``_latency``, ``_dp_hold`` and the ``tb_lane_tc_``
       of each, no plusarg (``dv/tests/lane/lane_path_sb.svh``, monitor ``tb_lane_kb_mon``
       bound to the ports of every ``vtm_kb_level``)
     - the paths leaving every level stage against ``vtm_model_detect_levels``, per vector (in
       vector order, with its lane-local vid) and per level: on the K-Best output (``dn_kb_*``;
       from the last stage, the input of the last-level/LLR unit) the count n_l, the rank
       order, and per path vid, level, rank, last flag, dp_cnt (\|DP_l\| on the last path),
       PED and the symbols of every layer (0 where not decided); on the discarded-path output
       (``lvl_dp_dp_*``) the paths of DP_l in key order with vid, level, index, last flag, PED
       and symbols. Every expected list must be seen; a test that compared no K-Best path
       fails; the counts compared are printed (``path check:`` line). Not observed: the
       last-level expansion, which is internal to the last-level/LLR unit (its first min(K, E)
       paths are the survivor list, compared with the outputs; the other K-1 show only through
       the LLRs), the chosen-DP list and the DP unit's completions (only through the
       chosen-DP count, counters and LLRs), the order inside the sorter and NC loop before a
       path leaves the stage (the bound ``vtm_kb_level_chk`` asserts their sortedness), and
       nothing at all in ``netlist-lane`` (a flat netlist has no level stage; the test says
       so). ``model_det`` compares the model's lists of every level with the independent
       Python implementation
     - in the suite (part of each test)
   * - ``tb_dist_random``, ``_kill``, ``_backpressure``, ``_rate``, ``_lanes`` and the ``_tc``
       of each (``dv/mk/tb_dist.mk``, ``dv/tests/dist``)
     - ``vtm_rz_dist`` at the macro-cell and test-chip parameters against a cycle-level reference
       model written from its unit page: each vector's cycle, lane, tag, R and z, record-free
       reports, ready and stall status; random tile orders over both engines, aborts mid-tile
       and reused record entries, stalls on every input with full queues and exhausted credits,
       one vector per cycle, sequence wrap; bound checker ``vtm_rz_dist_chk``. ``_lanes``: the
       lane choice of the unit page's contract (round robin among the lanes that hold all their
       credits, else among those with one), with slow lanes and credit returns so that every
       case occurs; the model's lane is checked on every vector, and the test fails unless each
       case is seen 50 times (a lane with all its credits chosen, and chosen over a lane with
       fewer; the fall-back to a lane with one credit, on each lane; the round robin past the
       lowest candidate, and wrapped). Breaks caught, each on a copy: ``di02`` (no fall-back),
       and the preference for lanes with all their credits dropped (``tb_dist_lanes`` at cycle
       224; ``tb_dist_rate`` passes on both)
     - in the suite
   * - ``tb_jobmgr_desc``, ``_ring``, ``_ring_abort_end``, ``_wrr``, ``_tiles`` and the ``_tc`` of
       each (``dv/mk/tb_jobmgr.mk``, ``dv/tests/jobmgr``)
     - ``vtm_job_mgr`` with models of the read DMA, the tile buffers with the distributor and the
       write DMA, and a scoreboard written from :doc:`descriptor`, :doc:`registers` and
       :doc:`interfaces`: every descriptor validation rule and the descriptor read error; the
       ring state table with job errors, single-step, drain and abort (also an ABORT in the cycle
       a drain ends); exact weighted round-robin order, also under back-pressure; tile and fetch
       generation for directed and random job shapes; bound checker ``vtm_job_mgr_chk``
     - in the suite
   * - ``tb_reorder_random``, ``_window``, ``_kill``, ``_reset``, ``_wrap`` and the
       ``tb_reorder_d4_`` and ``tb_reorder_tc_`` of each (``dv/mk/tb_reorder.mk``,
       ``dv/tests/reorder``)
     - ``vtm_out_reorder`` at 4 lanes x 128 entries, 4 x 4 and 1 x 16 against a queue model of
       in-order release, with its bound checker: out-of-order completion under write
       back-pressure, the full window with the output stalled, killed vectors, reset under
       traffic, sequence wrap
     - in the suite
   * - ``tb_rddma_random``, ``_axi``, ``_err``, ``_bp``, ``_reset`` and the ``_dw64`` of each
       (AXI_DW 64, NUM_QR 1; ``dv/mk/tb_rddma.mk``, ``dv/tests/rddma``)
     - ``vtm_rd_dma`` against a reference model of its bursts and output beats, behind a random
       AXI4 read subordinate (random ARREADY and latency, reordering and interleaving across IDs,
       SLVERR/DECERR/EXOKAY by address): every tile and descriptor beat and error pulse, the 4 KB
       and 16-beat split, AXI rules, 16 IDs in flight, AXI_ATTR, latencies, descriptor
       back-pressure, resets under traffic; bound checker ``vtm_rd_dma_chk``
     - in the suite
   * - ``tb_regs_map``, ``tb_regs_random``, ``tb_regs_reset`` (``_tc`` test-chip, ``_fastapb`` APB
       333 MHz and core 192 MHz, ``_odd`` ratio 3.36; ``dv/mk/tb_regs.mk``, ``dv/tests/regs``)
     - ``vtm_apb_cdc`` feeding ``vtm_regs`` against a model of :doc:`registers` below 0x400: every
       offset, reset value, access type, PSTRB lane, PSLVERR cause and refused write in each ring
       state; W1C with same-cycle events; ring configuration, control pulses, AXI attributes and
       interrupt outputs checked every core cycle; random traffic at three clock ratios; reset of
       both domains and of each alone (then both) under traffic; bound checkers
       ``vtm_apb_cdc_chk``, ``vtm_regs_chk``
     - in the suite
   * - ``tb_regs_ctrl_start``, ``_fastapb``, ``_tc`` (``_tc`` at the ``_odd`` clocks;
       ``dv/mk/tb_regs.mk``, ``dv/tests/regs``)
     - the start rule of ring CTRL (:doc:`registers`, CTRL, ENABLE) on every ring: CTRL writes
       with ENABLE = 1 and DRAIN, ABORT or STEP (each alone, with STEP_MODE, and together) and
       the plain ENABLE = 1 write (with and without STEP_MODE), PSTRB 1111, 0001 and 0011, in
       each of the six ring states, then across a change of the ring state from RUNNING or
       DRAINING to HALTED or STOPPED placed at 24 core-cycle offsets around the write; each
       write's pulses counted on the core side against the field rules (``enable_set`` only for
       the plain write, ``drain_req``, ``abort_req``, ``step_req`` for their bits, no
       ``enable_clr``), the read-back of ENABLE and STEP_MODE, refusal with SIZE 0; the model
       and ``vtm_regs_chk`` (``a_start_alone``) as in the row above. Break caught on a copy:
       ``enable_set`` formed from ENABLE alone fails all three (the test's own count, the model
       and ``a_start_alone``)
     - in the suite
   * - ``tb_wrdma_random``, ``_axi``, ``_status``, ``_kill``, ``_err``, ``_bp``, ``_stream``,
       ``_idle`` and the same eight with ``_dw64`` (``dv/mk/tb_wrdma.mk``, ``dv/tests/wrdma``)
     - ``vtm_wr_dma`` at AXI_DW 128 and 64 with its own AXI4 write subordinate: memory byte for
       byte against :doc:`memory_formats` (no stray byte), AXI4 rules (4 KB, WSTRB, WLAST, AW
       before W, IDs, 8 outstanding), retires and status acknowledges in order and form, kills by
       tag and mask, SLVERR/DECERR, back-pressure, dense bursts, close of a job's last burst;
       the idle close of a burst left open by a pause mid-job (``_idle``: AWVALID within
       IDLE_CLOSE plus two item walks plus 4 cycles of the last vector's handshake, 26 cycles at
       128 bits, 30 at 64); bound checker ``vtm_wr_dma_chk``
     - in the suite
   * - ``tb_dbg_cnt_map``, ``_ovf``, ``_random`` and the ``_tc`` of each (``dv/mk/tb_dbg.mk``,
       ``dv/tests/dbg``)
     - ``vtm_dbg_cnt`` alone at the macro-cell and test-chip parameters, its window request and
       every counter's increment driven directly, every answer and ``cnt_ovf_o`` compared in
       every cycle with a model written from :doc:`registers` (``dbg_cnt_model.svh``): every
       offset of 0x400 - 0x7FF (mapped, unmapped, misaligned) read and written with random
       strobes; reset values; freeze (RUN 0) under increments; CLEAR alone and with RUN; every
       counter preloaded near 2^32 and overflowed by increments of 1 and of the largest
       increment (wrap, sticky flag, pulse); in a carry cycle a W1C of the flag (stays set), a
       CLEAR (flag 0) and a write of the counter (no carry); random traffic with resets. Breaks
       caught, each on a copy of the unit: a carry that sets no flag, a counter that saturates
       instead of wrapping, a W1C that wins over a same-cycle carry, a write cycle's carry
       setting the flag, counting with RUN 0, strobes ignored, flags kept by CLEAR (each test
       fails on at least two of them)
     - in the suite
   * - ``tb_dbg_trace_queue``, ``_stop``, ``_wrap``, ``_filter``, ``_random``, the ``_tc`` and
       ``_d8`` of each, ``tb_dbg_trace_sat`` (``dv/mk/tb_dbg.mk``, ``dv/tests/dbg``)
     - ``vtm_dbg_trace`` alone (classes x sources x depth: 11 x 8 x 2048, 9 x 2 x 64, 5 x 3 x 8;
       ``_sat`` 32 x 8 x 4), its window request and every class's sources driven directly, every
       answer and ``trace_full_o`` compared in every cycle with a model written from
       :doc:`registers` and the unit page (``dbg_trace_model.svh``: filter, lowest source per
       class, queue register taken in its granted cycle, the round-robin order of
       ``vtm_rr_arb``'s contract, stop and wrap writes, TRACE_DROPPED three cycles after the
       drop); entries read back through TRACE_RPTR and TRACE_DATA0 - 2 field by field. Several
       sources of one class in one cycle, full class registers under every class firing, event
       storms; stop mode past full (count saturates, FULL, one pulse per CLEAR, refused events
       not counted), wrap mode over several depths (WRAPPED, TRACE_WPTR as the oldest, read
       pointer wrapping); random filters with strobes; resets, CLEARs, EN and WRAP changes,
       unmapped, misaligned and read-only accesses; TRACE_DROPPED saturating at 2^32 - 1 after
       about 17 million cycles of 255 drops each (``_sat``). Not covered: the timestamp's wrap
       at 2^32 cycles. Breaks caught, each on a copy of the unit: TRACE_DROPPED that never
       increments (every test but ``_sat``), that wraps instead of saturating (``_sat``), a
       full class register that counts no drop, stop mode that does not stop, WRAPPED never
       set, a count that does not saturate, the highest source kept (``_queue``,
       ``_tc_queue``), a trace-full pulse on every wrap, the ring filter ignored. ``_sat`` runs
       17.8 million cycles (``make run-tb_dbg_trace_sat``: 1,773 s wall with its build, machine
       load about 16)
     - in the suite; ``tb_dbg_trace_sat`` defined, not in ``TESTS`` (its run time;
       :doc:`known-issues`)
   * - ``tb_jm_bucket_rates``, ``_burst``, ``_change``, ``_wrap``, ``_reset``, ``_random`` and
       the ``_tc`` of each (AXI_DW 64; ``dv/mk/tb_jm_bucket.mk``, ``dv/tests/jobmgr``)
     - ``vtm_jm_bw_bucket`` alone with its bound checker ``vtm_job_mgr_bw_chk``: configuration,
       offered tile (cost parts) and descriptor request driven directly, items taken only when
       allowed, tile takes at least three cycles apart; every output compared in every cycle
       with a timed model (``tb_jm_bucket_model.svh``) written from :doc:`registers`
       ("Bandwidth regulation" with its timing rule: a tile against the level with the last
       cycle's charges subtracted; a descriptor read against BW_LEVEL plus the largest tile
       cost, as the unit page has it) and with an ideal bucket of the register map (no item
       without its tokens, no token created, at most two beats lost, an item it can pay for
       not held, level never above BURST). Rates 0, 1 - 3, 1 %, 0xFFFF and 0x1_0000 with BURST
       64 and 65535; BURST lowered and raised while full and throttled; RATE and EN changed
       while throttled; the level at 65535 beats; resets in every state. Breaks caught, each on
       the corrected copy below: no refill, no cap, no tile charge, regulation off blocking,
       the fraction's carry lost, RATE held while throttled (not ``_rates``), reset to an empty
       bucket, RATE's integer bit ignored (``_rates``, ``_wrap``); the tile charge also with the
       checker left out
     - in the suite; all twelve pass since the bucket's two fixes (the cap with the same
       cycle's fraction carry, a tile judged against the level minus the previous cycle's
       charges); on the RTL before them ``_rates`` and ``_tc_rates`` passed and the other ten
       failed
   * - ``top_bw_share``, ``top_bw_drain_abort`` (both configurations), ``top_bw_step_err``
       (test chip) (``dv/mk/dv_top_bw.mk``, ``dv/tests/top``)
     - bandwidth regulation with every ring backlogged, against the system model and the
       register map: a regulated ring's beats in windows of 20,000 and 6,000 cycles within 2 %
       of RATE plus BURST, a ring at rate 0 moving no beat, a rate changed at run time, the
       unregulated rings (single-tile groups) sharing the rest by WEIGHT with no turn shorter
       than its weight; drain and abort of a throttled ring (STATE, CONS, DONE_COUNT, ERR_CODE,
       BW_LEVEL, the THROTTLE trace entries); single-step, a bad descriptor and a read error on
       a throttled ring (one tile per STEP, BW_LEVEL falling by the tile's cost). The job
       manager's dispatcher checker ``vtm_job_mgr_disp_chk`` bounds how many other tiles a
       ring's tile waiting for a slot sees (it fails on the dispatcher before its starvation
       fix, :doc:`units/vtm_job_mgr`)
     - in the suite
   * - ``top_cg_compare`` (both configurations), ``tb_cg_ctrl``
     - coarse clock gating: each configuration runs a random job mix twice with one seed,
       gating on and with CTRL.CG_DIS = 1; both runs pass against the model and print the same
       signature (every AXI handshake with its cycle, the bytes written, the end cycle); the
       gate controller alone (two instances) against the integration chapter's rule in every
       cycle (work held or offered in the last HANG cycles, wake, CG_DIS, test mode, reset)
     - in the suite
   * - ``tb_dbg_evt_phases``, ``_random``, ``tb_dbg_cap_directed``, ``_random``, ``_reset``,
       ``tb_dbg_unit_random`` and the ``_tc`` of each (``dv/mk/tb_dbg.mk``, ``dv/tests/dbg``)
     - the debug unit's event map (every mapped counter increment compared each cycle with a
       model typed in from the register map's counter tables), the capture block (every
       capture-window answer against a model of the register map, reset values included) and
       ``vtm_dbg`` whole (the counter, trace and capture models with a trace-source model; all
       three windows and both interrupt pulses every cycle; ``vtm_dbg_chk`` bound). Breaks
       caught on copies are listed on :doc:`units/vtm_dbg`
     - in the suite
   * - ``tb_qr_csd`` (``dv/mk/tb_qr.mk``)
     - the gain compensation and normalisation cell ``vtm_qr_csd``: every input code of every
       configuration the engine and its output stage use, against the specification's formula
     - in the suite
   * - ``top_e2e_4x4_qam64``, ``top_random_jobs``, ``top_unaligned``, ``top_backpressure``,
       ``top_reset_traffic``, ``top_rand_init``, ``top_errors`` (both configurations) and
       ``top_latency`` (macro-cell) (``dv/mk/dv_top.mk``, ``dv/tests/top``, environment in
       ``dv/tb``)
     - the block through its APB and AXI ports against the transaction model
       ``dv/model/vtm_model_sys.cpp`` (which calls the QR and detection models): end-to-end
       jobs; random jobs over every size, ring, flag, stride mode and LLR_INV; unaligned and
       4 KB-crossing buffers; hard back-pressure with out-of-order, interleaved responses; reset
       under traffic; random initial state; every error code and validation rule with a clean
       second ring; single-vector latency. Port checkers ``vtm_top_axi_chk`` and
       ``vtm_top_apb_chk`` and every unit checker bound
     - in the suite
   * - ``top_ring_wrr`` (both configurations, ``dv/mk/dv_top.mk``)
     - weighted round-robin between rings (:doc:`registers`, "Weighted round-robin"): every ring
       backlogged with one-vector tiles and a distinct WEIGHT, tile commands counted per ring at
       the job manager's tile-command port through the bound probe ``vtm_top_probe``; in a window
       of six rounds with the set-up weights and one after new weights are written at run time:
       each ring's count within one tile per round of rounds x WEIGHT, no run longer than WEIGHT,
       no wait longer than the other rings' weights (the smallest weight never starved); every
       job compared with the model
     - in the suite
   * - ``top_disp_rec_wait`` (both configurations, ``dv/mk/dv_top.mk``)
     - a light ring among heavy rings whose groups need record entries (:doc:`units/vtm_job_mgr`,
       contract; :doc:`descriptor`, "Weighted round-robin"), every ring of SIZE 4 with two jobs:
       on the test chip ring 0 at WEIGHT 15 (G 2 and 8) and ring 1 at WEIGHT 6 (G 11 and 3),
       reads answered after 40 cycles and write responses held 800 to 1,500 cycles; on the macro
       cell ring 0 at WEIGHT 1 beside seven rings at WEIGHT 15, 1 x 1 QPSK jobs of G 5 and 200
       and 250 vectors, a phase at a memory latency of 40 cycles and one at 1 cycle. The
       dispatcher checker ``vtm_job_mgr_disp_chk`` must not fire while the light ring's opening
       tiles wait for record entries between its slot waits; every job against the model; in the
       window in which every ring has tiles (tile-command port, bound probe ``vtm_top_probe``)
       each ring takes at least a quarter of its weighted share; the light ring's next tile needs
       a record entry while every entry is in use in some cycle (record-entry monitor)
     - in the suite
   * - ``top_ring_drain`` (both configurations, ``dv/mk/dv_top.mk``)
     - DRAIN of ring 1 while its jobs are active (:doc:`descriptor`, ring state machine): IDLE
       after reset, DRAINING then STOPPED; the active jobs finish (CONS = DONE_COUNT, status
       words), the later ones write nothing and nothing of them, nor a descriptor, is read after
       DRAINING; nothing of the ring is read while STOPPED; the other rings dispatch tiles and read
       RUNNING meanwhile; after ENABLE every job of every ring is compared with the model. Hits the
       ring-state cover points idle, draining and aborting (an abort with a descriptor read
       outstanding and no active job ends the test)
     - in the suite
   * - ``top_ring_ctrl_race`` (both configurations, ``dv/mk/dv_top.mk``)
     - the drain, abort and step sequences of :doc:`registers` against a ring that halts or
       stops between software's STATE read and its CTRL write (:doc:`descriptor`, ring state
       machine), on ring 0: a drain written across a halt by an H read SLVERR, a STEP written
       across a halt in single-step mode, an abort written across the end of a drain (B
       responses held, then released). The read's offset from the failing read's AR, or from
       the release, is swept cycle by cycle from 70 cycles before the end (found by a first try
       without the write) to 10 after it; the bound probe ``vtm_top_probe`` gives the ring state
       at the cycle each write reaches the core, and the test fails when no try has software
       read RUNNING (DRAINING) with the write arriving after the halt (the stop), or when the
       sweep does not reach from before the end to after it. Every try: STATE ends HALTED
       (STOPPED), no read of the ring's descriptors or its jobs' inputs after the end, the jobs
       after CONS write nothing; ring registers, ERR_CODE, JOB_ERR and RING_ERR against the
       model (the abort cases against the register chapter), every job's LLRs and status word
       against the model, the halted ring's remaining job after it is enabled again
     - in the suite
   * - ``top_replay_random``, ``top_replay_store_full``, ``top_replay_abort``,
       ``top_replay_rd_err`` (both configurations, ``dv/mk/dv_top.mk``)
     - the rotation replay at the top (groups of more than one tile): random jobs with G from
       1 to 64 on every ring, one job with G = 4096, back-to-back jobs changing NT,
       constellation, K and G; the direction store full under write back-pressure and slow
       reads, with TILE_H tiles held for a record entry; abort while a group is half replayed;
       read errors in TILE_Y tiles and in the H of a multi-tile group. Against the model; the
       record-entry monitor (below) checks every tile command, replay vector and free pulse
       and that every entry is free once the rings are idle
     - in the suite
   * - ``top_ring_states``, ``top_hy_offsets`` (both configurations),
       ``top_replay_g_mid``, ``top_irq_mask`` (test chip) (``dv/mk/dv_top_cov.mk``)
     - cover points the other top-level tests leave unhit (``make dv-top-coverage``): every ring
       state read on every ring (IDLE after reset, RUNNING, DRAIN of every ring with
       its job active: DRAINING then STOPPED; ABORT of every ring with a descriptor read
       outstanding: ABORTING then STOPPED, ST_ABORTED, CONS and DONE_COUNT unchanged, the job not
       started; a bad descriptor on every ring: HALTED at it, repaired, RUNNING); every pair of H
       and y offsets within a bus beat, one aligned and the other not included, LLR areas at
       every byte offset; G = 65, 100, 257, 1,000 and 4,095 (last groups of 3, 1, 20, 3 and 2
       vectors) beside random G from 65 to 300 on the other ring, with the record-entry
       monitor; interrupt events with IRQ_ENABLE 0 (outputs low in every cycle, status and
       RING_DONE / RING_ERR against the model), then the pending status unmasked bit by bit
       (each output rises or falls within 64 cycles of the IRQ_ENABLE write). Every job against
       the model
     - in the suite; run on the test chip only so far (:doc:`known-issues`)
   * - ``top_throughput``, ``top_qr_interval``, ``top_abort_lanes``, ``top_desc_err_rob_full``
       (macro-cell, ``dv/mk/dv_top_perf.mk``)
     - the throughput and QR targets of :doc:`performance` (``top_qr_interval`` with a G = 12
       job whose TILE_Y tiles run through the replay meanwhile); two corner cases of the
       requirements (below)
     - in the suite; ``top_throughput`` is listed in :doc:`known-issues` while it fails
   * - ``top_dbg_counters``, ``top_dbg_trace``, ``top_dbg_capture``, ``top_dbg_step``,
       ``top_dbg_pstrb`` (both configurations) and ``top_dbg_cost`` (macro-cell)
       (``dv/mk/dv_top.mk``); ``top_dbg_trace_err``, ``top_dbg_step_credit`` (both
       configurations) and ``top_dbg_cost_g12`` (macro-cell) (``dv/mk/dv_top_dbg.mk``)
       (``dv/tests/top``; register access ``dv/tb/vtm_dbg_regs.svh``, the testbench's AXI counts
       ``dv/tb/vtm_dbg_axi_ref.svh``)
     - the debug unit through its registers: counters 1 - 9 equal to the testbench's counts of
       the AXI handshakes (stalls forced by the memory withholding ARREADY, AWREADY, WREADY),
       CYCLES to the cycles between the CNT_CTRL writes, vectors, descriptors and tiles to what
       was submitted, each lane's VECTORS, DP_USED and RELAXED to the vectors a bound probe
       (``dv/tb/vtm_lane_probe.sv``) saw it deliver and the model's counts of those, freeze,
       clear, preload near 2^32, overflow flags, IRQ_STATUS.CNT_OVF
       and ``irq_cnt_ovf_o``; trace entries against the testbench's log of the events it made
       happen (DESC, START, TILE, QR_DONE, DONE, STATE) in stop and wrap mode, with a filter,
       TRACE_FULL and ``irq_trace_full_o`` once per fill in stop-when-full and in wrap mode;
       dropped events: events made minus entries equal TRACE_DROPPED (exact below the depth,
       and through TRACE_WPTR in wrap mode; at least TRACE_DROPPED in a full stop-mode trace,
       whose refused events the register map does not count), with the fills and a burst made of
       one-vector tiles on every ring at once; the trace read out with back-to-back APB reads;
       ERROR with the model's status (H and y read errors, LLR write errors, descriptor read
       errors, bad descriptors), ABORT and the state changes of an
       error halt and of an abort (``top_dbg_trace_err``: TILE and QR_DONE logged from the tile
       command and QR output handshakes through the bound probe, ring, job tag and status
       through the log, time order against the job's START and TILE entries and the ring's
       HALTED or STOPPED change, each event's time between its cause on the bus or APB and
       software seeing the result, the ERROR and ABORT kind bits and a ring bit of the filter
       each cleared once); capture of random vectors of random jobs against ``vtm_model_qr``
       and ``vtm_model_detect`` (R, z, survivor list, counts, LLRs) and descriptor flag 2;
       single-step by descriptor flag 3 (one tile's y reads per STEP write, ring registers
       between steps, another ring running meanwhile, bit-exact results) and the held STEP
       credit (``top_dbg_step_credit``, STEP_MODE 1: a STEP with the ring idle, one between the
       tiles of two jobs and two with the ring idle each let exactly one tile of the next
       flag-3 job go, then one more per STEP, counted at the tile command handshake); PSTRB on
       every writable register class (RW, W1C, W1P, ring CTRL byte 0); the debug throughput
       cost (everything enabled against everything disabled, 1 % limit) on the throughput
       target's job (``top_dbg_cost_g12``: 4 x 4 64-QAM, K = 10, 4,096 vectors, G = 12,
       40-cycle memory; doorbell to interrupt and the lanes' intake span; the enabled run's job
       also sets descriptor flag 2) and on the same job with G = 4 (``top_dbg_cost``, more
       QR_DONE events per vector). Not checked: an event queue that overflows (no traffic of
       these tests has dropped an event in either configuration, so TRACE_DROPPED is compared
       at 0 only), REP_DONE trace events, the rotation replay's counters (engine counters 5 to
       8), the tag of the ERROR entry of a descriptor whose read failed (the register map takes
       it from a descriptor whose content is not used), and a STEP written while STEP_MODE is 0
       and the ring has no job
     - in the suite
   * - ``tb_replay_directed``, ``_random``, ``_late``, ``_gen``, ``_stall``, ``_reset``,
       ``_perf`` and the ``_rd4`` of each (REC_DEPTH 8 and 4; ``dv/mk/tb_replay.mk``,
       ``dv/tests/replay``)
     - ``vtm_rot_replay`` alone with its bound checker and the handshake checker on all three
       ports, a job-manager model allocating record entries with their generation bits: every z
       (and hdr, vec, last, err) against ``vtm_model_replay`` and, for the same y, the QR
       model's own y path, in arrival order; no z before its group's record, the input held
       while the entry holds another generation or no record. Every NR x NT with G = 5, 8, 12,
       13 and every stimulus kind (``_directed``); random groups, G 5 to 204, records up to 300
       cycles late, gaps and back-pressure, groups cut short (``_random``); records 100 to 400
       cycles after their vectors (``_late``); entries reused across generations with the
       stale record still stored (``_gen``); output stalls of up to 3,000 cycles with records
       taken meanwhile, gaps on both inputs (``_stall``); resets of 1 to 8 cycles under traffic
       with random generation bits after them (``_reset``); at least one vector per 4 cycles at
       both ports for every size, one group and interleaved groups (``_perf``)
     - in the suite
   * - ``tb_jobmgr_bw``, ``tb_jobmgr_bw_tc`` (``dv/mk/tb_jobmgr.mk``, ``dv/tests/jobmgr``)
     - the job manager's bandwidth regulation, beats counted at the unit's ports by the register
       map's rule (fetch commands by address and length, tile commands by LLR address and
       bytes, one beat for a job's last tile with status write-back), independently of the
       design's cost logic: a regulated ring's beats never above BURST plus the rates written,
       at least 80 % of its rate over a long job; an unregulated ring's job as fast beside a
       ring at 1/32 beat per cycle (within 10 % plus 100 cycles); a rate raised mid-job; DRAIN
       and ABORT of a throttled ring; regulation off again (BW_LEVEL reads BURST); the
       scoreboard of the other job-manager tests meanwhile
     - in the suite
   * - ``tb_jobmgr_starve``, ``tb_jobmgr_starve_tc`` (``dv/mk/tb_jobmgr.mk``,
       ``dv/tests/jobmgr``)
     - progress of a ring with multi-tile groups (ring 0, weight 1, G = 12) beside rings of
       single-tile groups (weight 4, backlogged), with the tile buffers' slots the bottleneck
       (a slot read out at most once per 16 cycles): ring 0's 60 tiles complete within twice
       its weighted share while the other rings still have tiles, each wait bounded by the
       dispatcher's progress checker ``vtm_job_mgr_disp_chk``; every tile checked by the
       scoreboard
     - in the suite
   * - ``tb_jobmgr_recwait``, ``tb_jobmgr_recwait_tc`` (``dv/mk/tb_jobmgr.mk``,
       ``dv/tests/jobmgr``)
     - a light ring (ring 0, weight 1) among heavy rings (weight 15), every ring's groups of
       G = 5 taking a record entry, with the record entries the bottleneck (the tile model
       reports each entry free 400 cycles late): every ring's tiles dispatched exactly once
       (count against the model's tile list, each tile checked by the scoreboard) and every
       job complete; per ring, the other rings' tiles taken on an engine its next tile could
       use while it waits without waiting for a record entry, counted at the unit's ports, at
       most (NUM_RINGS - 1) * 15, and the dispatcher checker's ``a_progress`` meanwhile; every
       ring at least a quarter of its weighted share while all rings have tiles; the traffic
       itself (ring 0's waits cut by record waits at least 10 times, their sum across the
       record waits above the bound). The dispatcher checker that summed its count across
       record waits fails both (``a_progress``)
     - in the suite
   * - ``tb_lane_dp_hold``, ``tb_lane_tc_dp_hold`` (``dv/mk/tb_lane.mk``, ``dv/tests/lane``)
     - every DP-bound NT x constellation x K of the detection specification's table that the
       configuration has, 200 random-SNR vectors each streamed alone, against the model (LLRs,
       counters, survivor list, paths): each vector's chosen-DP list leaves the DP unit in
       max(1, ceil(A/2)) transfers for A chosen DPs, never more than the size's worst-case
       interval; per size, how many vectors hold a DP place beyond I = max(K, 4), printed
     - in the suite

Bound checkers without a test row of their own (each runs in the tests named; the breaks listed
were planted one at a time in a copy of the RTL in the build folder, not by a switch):

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Checker (bound in)
     - What it asserts
     - Breaks caught
   * - ``vtm_kb_dpq_chk`` (``dv/checkers/vtm_kb_dpq_bind.sv``, every level stage's DP store
       ``vtm_kb_dpq``; in every ``tb_lane_`` test through ``dv/tests/lane/tb_lane_chk.f``)
     - its own copy of DP_l from the load port (PED, slot, the slot's symbols of layers
       LAYER_LO .. NT_MAX-1) and a mask of the slots held: the store's count of paths left
       equals the copy's, at most K_MAX-1, free and valid follow it (``a_occ``, ``a_occ_load``);
       the loaded slots in range and distinct (``a_load_slots``), the slot the table is read by
       held and the next path's (``a_sel_held``); no load while a slot is held
       (``a_no_write_held``); each path sent names a held slot and clears it, the last one the
       only one left (``a_free_once``); each path sent equal to the copy's next entry
       (``a_out_path``)
     - test-chip set, ``tb_lane_tc_sizes`` and ``tb_lane_tc_streams`` on their seeds (each run
       with an error limit, first assertion named): the path read by the next entry's slot
       (``a_out_path``); the entries not shifted at a send (``a_sel_held``); the last flag one
       path early (``a_free_once``); the count loaded one too high (``a_occ``); the NC loop
       handing over list entry 1's slot for every entry (``a_load_slots``). Not shown failing:
       ``a_no_write_held`` and ``a_occ_load``: an NC loop whose last announcement ignores the
       store's free flag passes all five lane tests of each set (sizes, streams, pressure,
       dp_hold, sorter_full on the macro-cell set; sizes to latency on the test-chip set), as
       the store has always sent DP_l before the next vector's last announcement in them
   * - ``vtm_dp_unit_chk`` (``dv/checkers/vtm_dp_unit_bind.sv``; every ``tb_lane_`` test and
       every top-level test)
     - besides the rows' lower layers (``a_kb_low``, ``a_dp_low``, ``a_lst_low``): the row
       itself, a decided symbol being odd. A K-Best or discarded path of a stage's level has
       that level's symbol (layer ROW's imaginary part on an imaginary row, both parts on a real
       row: ``a_kb_row``, ``a_dp_row``); each entry of the list completed to the level above has
       that level's symbol (``a_lst_row``); the last stage's list has layer 0's imaginary part
       and not its real part (``a_last_lst_row``)
     - test-chip set: a packer (``vtm_dp_pack``) that clears the row's imaginary symbol instead
       of its open real one fails ``tb_lane_tc_sizes`` on ``a_lst_row`` and
       ``tb_lane_tc_streams`` on ``a_last_lst_row`` (the old ``a_lst_low`` passes such lists);
       an NC loop whose hand-over to the DP store drops the current child's symbol fails both
       on ``a_dp_row``; an NC loop that announces its paths without the level's symbol fails
       ``tb_lane_tc_sizes`` on ``a_kb_row`` (``tb_lane_tc_streams`` first on the LLR unit
       checker's ``a_first_path``, ``a_kb_row`` after it)
   * - ``vtm_rot_replay_chk`` ``a_rec_held`` (``dv/checkers/vtm_rot_replay_bind.sv``;
       ``tb_replay_*`` and every top-level test of a design with the replay)
     - no record is written to an entry while vectors of the group it holds (entry and the
       generation of its record) are inside the replay, counted from their input transfer to
       their output transfer; vectors of the entry's next group may wait at the input
     - test-chip top built from a copy whose distributor reports a record entry free at every
       TILE_Y tile's last vector, not only the group's: ``top_replay_store_full`` (seed 116,
       error limit raised) fails on ``a_rec_held`` at 3,167,000 ps, after the distributor and
       job manager checkers' ``a_rec_free`` and ``a_rec_report`` (2,591,000 and 2,915,000 ps).
       In ``top_replay_random`` on the same copy it does not fire: the group's later vectors had
       not reached the replay when the entry was rewritten (one generation bit later they
       matched a newer group's record). No slip inside the replay writes a record (the records
       come from the engine, or the unit testbench), so none is shown at unit level
   * - ``vtm_job_mgr_disp_chk`` ``a_progress`` (bound to ``vtm_tile_disp`` at the end of its
       file; every ``tb_jobmgr_`` test and every top-level test)
     - per ring, the other rings' tiles taken on an engine the ring's offered tile could use
       while the tile waits with its tokens (or with its tokens being checked) are at most
       (NUM_RINGS - 1) * 15; the count restarts when the ring's tile is taken, when the ring has
       no tile left, while it is throttled and while its tile waits for a record entry (a
       TILE_H tile that opens a group while no engine has a free entry), so the waits for a
       slot between record waits are bounded, not their sum across them
     - a copy of ``vtm_wrr_arb`` whose holder never ends its run while it requests, with the
       arbiter's own checker left out: ``tb_jobmgr_wrr`` fails on ``a_progress`` (ring 4, 106
       of 105) and ``tb_jobmgr_wrr_tc`` (ring 1, 16 of 15; with the arbiter's checker its
       ``a_wait_bound`` fires in the same cycle). ``tb_jobmgr_recwait`` and ``_tc`` pass on
       that copy: its record waits cut every wait
   * - ``vtm_rz_dist_rec_chk`` (bound to ``vtm_top`` at the end of its file; every top-level
       test)
     - the distributor's vectors counted per engine, entry and generation from the QR and replay
       ports to the send: the R of an entry is written by its group's TILE_H vector 0 only
       (``a_r_write_vec0``) and only when the entry's previous group has no vector left in the
       distributor (``a_r_held``); every send of a group's vector was taken (``a_send_counted``).
       A shadow of each engine's free entries, set by the distributor's report and by a context
       freed with its group open, cleared by the allocation: the job manager allocates only
       shadow-free entries (``a_alloc_free``), a report names an allocated entry
       (``a_report_alloc``), a context freed with its group open frees an allocated entry with
       no vector of the group left in the distributor (``a_abort_free``)
     - the copy of the row above (early free reports): ``top_replay_store_full`` fails on
       ``a_r_held`` at 3,171,000 ps (R of entry 0 overwritten while 4 vectors of its group
       remain) and ``a_report_alloc`` at 3,541,000 ps; ``top_replay_random`` fails on
       ``a_report_alloc`` (with ``a_rec_free`` and ``a_rec_report``, at 2,793,000 ps; 1,269
       scoreboard errors), ``a_r_held`` silent there for the reason above;
       ``top_random_jobs`` and ``top_errors`` pass on it. A distributor that writes the R of a
       group of one tile at its (zero) record entry instead of the FIFO region fails
       ``tb_dist_random`` on ``a_r_write_vec0`` at 15,000 ps, with the checker's distributor part
       bound into the unit testbench by a demonstration bind in the build folder (job-manager
       ports tied off; the product passes that build). Macro-cell top built from a copy whose
       record allocator also frees the entry of a context freed with its group closed (its
       last group's entry, by then reported and possibly given to another group):
       ``top_replay_random`` fails first on ``a_alloc_free`` at 5,599,000 ps (the job
       manager checker's ``a_rec_new`` a cycle later), then ``a_report_alloc``,
       ``a_rec_held`` and ``a_r_held``; ``top_replay_store_full`` first on ``a_alloc_free``
       at 29,303,000 ps, then ``a_rec_held`` and ``a_r_held``; ``top_random_jobs`` passes on
       it. Not shown failing: ``a_abort_free``, ``a_send_counted``
   * - Ring start: ``vtm_regs_chk`` ``a_start_alone`` (``tb_regs_*`` and every top-level
       test); ``vtm_job_mgr_chk`` ``a_start_alone``, ``a_start_only`` (``tb_jobmgr_*`` and every
       top-level test); ``vtm_ring_ctrl_fv`` ``m_start_alone``, ``p_into_running``,
       ``p_run_cmd_no_start`` (``formal-ring`` and ``tb_jobmgr_*``)
     - ``vtm_regs`` sends ``enable_set`` (the start command) never together with ``drain_req``,
       ``abort_req`` or ``step_req``; at the job manager's port the same, and a ring in IDLE,
       STOPPED or HALTED keeps its state in the next cycle unless it receives a start command.
       ``formal-ring`` assumes ``m_start_alone`` (the same rule; checked like an assertion in
       simulation) and proves that a ring enters RUNNING only from IDLE, STOPPED or HALTED on a
       start command without DRAIN, ABORT and STEP (``p_into_running``) and that a DRAIN, ABORT
       or STEP write leaves those states unchanged (``p_run_cmd_no_start``); its cover task
       reaches a DRAIN and STEP write in HALTED (``c_step_in_halted``)
     - ``enable_set`` formed from ENABLE alone in ``vtm_regs``: ``tb_regs_ctrl_start`` (all
       three sets) on ``vtm_regs_chk`` ``a_start_alone``. A ring controller that also starts on
       ``drain_req``: ``tb_jobmgr_ring`` on ``a_start_only``, ``p_into_running`` and
       ``p_run_cmd_no_start``. The job manager testbench's register driver forming
       ``enable_set`` from ENABLE alone: ``tb_jobmgr_bw`` on ``vtm_job_mgr_chk``
       ``a_start_alone`` and ``m_start_alone``. ``formal-ring`` without ``m_start_alone``: both
       properties fail (base case, step 3)

The list of every bound checker and its bind file is ``dv/checkers/checkers.f`` (after
``rtl/vtm.f`` and ``rtl/top/top.f``).

Static checks
-------------

``make lint`` runs Verilator ``-Wall`` and slang ``-Weverything`` on every lint top (each
``dv/mk/*.mk`` names its units; the two configuration wrappers are lint tops) and the Verible
format check on every ``.sv`` and ``.svh`` file; the tops run in parallel (``LINT_JOBS``).
It also runs the bind check (``make lint-binds``, ``dv/mk/lint_binds.mk``,
``lint/vtm_bind_lint.py``): Verilator and slang both make an implicit net of a name in a port
connection that the scope does not have, so a bind whose checker port names a signal missing
from its target compiled and watched a constant. Every simulator build of ``make test``
(Verilator command taken from ``make -n``: its files, defines, parameters and top) and every
``read_slang`` call of the proof files in ``dv/formal`` is elaborated with slang as one
compilation unit behind ```default_nettype none``, so such a name is an error. Not checked:
the netlist and coverage simulations. Waived: slang's ``range-oob`` (the tile-buffer
testbench's garbage command takes bits 130:0 of a 128-bit word, in
``dv/tests/tilebuf/tilebuf_cmd_driver.svh``). On the RTL of this release no bind named a
missing signal; a copy of ``vtm_kb_level_bind.sv`` connecting ``q_fc_cnt_qq`` fails the check
on both lane builds.

``make elab`` runs Yosys (``read_slang``) on every elaboration top, in parallel (``ELAB_JOBS``):

- unit tops and ``vtm_top_testchip``: elaborated flat; no latch cell, and ``check -assert``
  (combinational loop, wire with two or more drivers, used wire without a driver) on the flat
  netlist;
- ``vtm_top_macro`` (``dv/scripts/vtm_elab.py``; flat it needed about 9 GB): step 0 reads the
  design once and merges modules that are identical apart from Yosys's generated numbering (the
  front end makes one module per instance: 1,375 merged into 327); step 1 elaborates each
  distinct module and runs the latch select and ``check -assert`` in each
  module, which covers latches, conflicting drivers (also two instance outputs, or an instance
  output and the module's own logic, on one wire of the parent), undriven wires and loops within
  a module; step 2 goes from the leaves to the top, reduces each module to the logic on
  combinational paths from its inputs to its outputs (flip-flops and clocked memory ports
  removed, every cell outside both cones removed, the wires they drove tied to 0) and checks each
  parent with its children's reductions flattened in, so a loop through any number of module
  boundaries is found in the module where it closes. Not a Yosys finding in step 1: an input port
  of an instance left unconnected; Verilator ``-Wall`` (PINMISSING) and slang report it in
  ``make lint``;
- ``make elab-selftest`` (part of ``make elab``): the script must find a loop through two levels
  of hierarchy in a small design it writes, and report none when a flip-flop breaks the path.

Internal signals reach the top-level tests only through bound probe modules
(``dv/tb/vtm_probe_bind.sv``): ``vtm_top_probe`` in ``vtm_top`` (tile commands, QR engine ports,
distributor-to-lane, lane-to-reorder and reorder-to-write-DMA handshakes, retire pulses, kill
mask), ``vtm_rep_probe`` in ``vtm_rz_dist`` (replay output vectors, record-entry free pulses)
and ``vtm_jm_probe`` in ``vtm_job_mgr`` (REC_DEPTH); the classes read their interfaces through
``vtm_probe_pkg``, never through hierarchical references. The record-entry monitor
(``dv/tb/vtm_rec_monitor.svh``) runs in every top-level test of a design with the replay and
checks, from those handshakes and the rotation replay's contract: a group with more than one
tile takes the lowest free entry of its engine with its generation bit flipped; single-tile
groups carry entry and generation 0; TILE_Y tiles, the R written by the group's first vector
and every replay vector name the entry their group holds, with its generation; a free pulse
names a held entry whose group's last vector has left the replay; an entry of a killed context
is free when the context is; and at the end of every test every entry is free.

Corner cases of the requirements
--------------------------------

Ring abort while tiles of the ring are in all four lanes
   ``top_abort_lanes`` (in the suite). Ring 0 runs a 512-vector 4 x 4 64-QAM K = 10 job, ring 1 a
   64-vector job; when every lane holds a vector of ring 0, ring 0 is aborted. Checks: ring 0
   reaches STOPPED with ST_ABORTED, CONS and DONE_COUNT past the job, the LLR bytes written are
   a prefix of the area and equal the model's, every dispatched vector retires once; ring 1
   matches the model.
A zero or rank-deficient H column reaching CORDIC vectoring
   ``tb_qr_corner`` and ``tb_qr_corner_mod64`` (in the suite): zero columns at every position,
   zero rows, dependent and identical columns, for every NR x NT, bit for bit against the model.
   At the top level, planned (no top-level test builds such an H).
Equal PEDs across the sorter with a fixed tie order
   ``tb_lane_ties`` and ``tb_lane_tc_ties`` (in the suite): equal-PED constructions, survivor
   order and LLRs against the model; the ties the sorters saw are counted and must not be 0; the
   K-Best list of every level, in rank order, and DP_l against the model (path check), so that
   a tie decided the wrong way at an upper level fails even where the LLRs do not change.
Back-to-back jobs changing NT, constellation and K in the same pipeline
   ``tb_lane_streams`` and ``tb_lane_sizes`` (in the suite): size changes from vector to vector
   without a drain, at lane level. At the top level ``top_random_jobs`` mixes sizes between
   jobs (in the suite); ``top_replay_random`` (both configurations, in the suite) submits twelve
   jobs behind one doorbell, each changing NT, constellation, K and G from the one before, so
   that they meet in the same pipeline (and, in the test chip, in its one lane).
A read error on a descriptor in the middle of a ring while the reorder buffer is full
   ``top_desc_err_rob_full`` (in the suite). Five jobs; job 2's vectors fill the reorder buffer
   while the write channel is held; the descriptor read of job 3 returns SLVERR. Checks: jobs 1 and
   2 complete ST_OK, the ring halts with ST_DESC_ERR, ERR_ADDR descriptor 3, CONS 2; descriptors 4
   and 5 are not read; after re-enabling, jobs 3 to 5 complete ST_OK.

Netlist simulation
------------------

Unit tests run on the Yosys netlist of their unit instead of its RTL (``dv/mk/netlist.mk``), so that
a construct that the synthesis front end (``read_slang``) and the simulator (Verilator) read
differently fails a test; such a construct is known: a bit-select, part-select or cast of a signed
typedef'd vector, which ``read_slang`` sign-extends where SystemVerilog (and Verilator)
zero-extends. ``dv/scripts/vtm_netlist.py`` reads the unit's file lists as the layout flow does
(``syn/flist.sh``; ``read_slang`` with the flow's options), with the parameters of the test's RTL
build, and writes a flat netlist (``write_verilog -noattr``) of Yosys's generic gates (level
``gates``: ``synth -flatten -noabc``) or of word-level cells (level ``words``: the same front end
and synth's coarse passes, no gate mapping; :doc:`synthesis`, "Netlist simulation", says why and
what each level covers); the RAM wrappers of ``rtl/common`` are black boxes there and are simulated
from their RTL (neither unit has one today). A wrapper in ``dv/netlist`` gives the netlist the
unit's name, parameters (compared with those the netlist was synthesized with: another value stops
the build) and ports, so that the testbench, its scoreboard and the reference model are the unit
test's own. The tests run through the unit's own make rules, with the design list pointed at the
netlist and the checker list cut to the checkers of the unit's ports.

``netlist-qr``
   ``vtm_qr_engine`` at MOD_MAX 256-QAM, level ``gates``: ``tb_qr_directed``, ``tb_qr_random``,
   ``tb_qr_stall``, ``tb_qr_corner``, ``tb_qr_perf``, ``tb_qr_reset`` on their seeds. Bound:
   ``vtm_qr_engine_chk`` (all three ports) and the handshake checkers of the testbench top. Left
   out: ``vtm_qr_engine_stage_chk`` and ``vtm_qr_engine_bank_chk``, which bind to ``vtm_qr_stage``
   and ``vtm_qr_bank`` and read their internal signals; the flat netlist has neither module.
``netlist-qr-mod64``
   The same at MOD_MAX 64-QAM with the ``_mod64`` tests.
``netlist-lane``
   ``vtm_lane`` in the test-chip set (K_MAX 4, MOD_MAX 64-QAM, IN_DEPTH 1), level ``words``:
   ``tb_lane_tc_streams`` (every NT x constellation x K of the set, four SNRs each). The points
   that ``tb_lane`` and ``vtm_lane_chk`` observe inside the lane (FIFO pop, vector number, first
   stage ready, survivor list and chosen-DP port of the LLR unit) are made output ports of the
   netlist before optimisation and appear in the wrapper under their RTL names. Bound:
   ``vtm_lane_chk`` and the testbench top's handshake checker. Left out: the checkers of the
   level stages (``vtm_kb_level_chk``), of the sorters and NC loops (``vtm_kb_sorter_chk``,
   ``vtm_kb_nc_chk``), of the DP unit and of the LLR unit, the testbench's tie counter in the
   sorters (read only by the ``ties`` test) and its path monitor on the level stages' ports (the
   path check is not run there, and the test prints so), which bind inside the lane.
``netlist-selftest``
   ``dv/netlist/selftest``: a module that widens a bit-select and a part-select of a signed
   typedef'd vector. Its test (every input, against the zero-extended value) must pass on the RTL
   and fail on the netlist at both levels; then the netlist script must fail, and leave no netlist,
   when Yosys fails or exits without writing one.

A Yosys error, a finding of ``check -assert`` on the netlist, a missing netlist, a failed test or
a port checker that is not in the simulator build fails the target. None of these targets is in
``make test``: the QR engine's netlist and its simulator are large builds, and the suite is
already over its time target.

Mutation run
------------

``make mutants`` (``MUT_COUNT=30``, ``MUT_SEED=20261219``, ``MUT_JOBS=3``), started on a8371cb
(the fault table then had 49 faults, from every unit folder but the package; the run drew 30).
Each fault copies the working tree when its turn comes, and during the run the tree gained the
layout-flow, reorder-format and distributor commits up to 3373239, so the later faults ran on
that tree. 25 killed, 5 survived. The survivors were run again with further
unit tests added to their rows (``dv/scripts/vtm_mutants.py run --ids ...``, the same copies
and rules); results:

- ``qr01`` (the normalisation's rounding constant loses its +1 per negative digit): survived
  ``tb_qr_directed``, killed by ``tb_qr_random``, now in its row.
- ``di01`` (the distributor's R store written by every vector of a TILE_H tile, not only vector
  0): survived ``tb_dist_random``, ``tb_dist_rate`` and ``tb_dist_backpressure``. Equivalent in
  function: the R words stay at the head of the engine's R-word queue until the tile's last
  vector (``hr_ready`` pops them with ``sel.last``), so every vector of the tile writes the
  same R into the same entry, and the group's TILE_Y reads come after the tile (tile order).
  The extra writes cost power only.
- ``wr03`` (the write DMA's idle close of an open burst removed): survived ``tb_wrdma_random``,
  ``tb_wrdma_stream`` and ``tb_wrdma_bp``. Not equivalent: a burst left open while the vector
  stream pauses mid-job is written only when the stream resumes or the job's last vector
  closes it, a latency and not a data fault. ``tb_wrdma_idle`` (added to its row) bounds the
  time from the last vector before a pause to its burst's AWVALID (26 cycles at 128 bits;
  25 measured on the RTL): killed (``make mutant-wr03``; AWVALID 78 to 415 cycles after the
  handshake).
- ``jm04`` (a record entry handed out while none is free): survived ``tb_jobmgr_tiles``, which
  does not exhaust the record entries (listed in :doc:`known-issues`). ``top_replay_store_full``
  run on a copy with the fault (test-chip simulator built from the copy, the test's seed 116):
  killed at cycle 1,237 (the record-entry monitor: a TILE_H tile takes entry 0 while a context
  still holds it; ``vtm_job_mgr_chk`` ``a_rec_new``: entry allocated twice); now in its row.
  The macro-cell run of the copy was not made. ``make mutant-jm04`` builds both top-level
  simulators of the copy without the top-level build lock.
- ``ln02`` (the level sorter takes an entry with its list full): survived ``tb_lane_streams``
  and ``tb_lane_pressure``, in which the list never filled while an entry was offered (their
  output ready is drawn per cycle, so the output is never held for long). The list can fill:
  with K = K_MAX and every level holding K parents, a stage whose loop is held
  by a stalled output keeps taking the next vector's first children behind the complete one,
  K_MAX + 2 places in all. ``tb_lane_sorter_full`` and ``tb_lane_tc_sorter_full`` (added to
  its row; the stimulus is written from the lane's contract and sizes, not from the sorter's
  internal names) stream such vectors while the output stalls for 200 to 400 cycles at a time;
  they pass on the RTL, and on a copy with the fault both fail, at cycles 151 and 67
  (``vtm_kb_sorter_chk`` ``a_alloc``: a new entry without exactly one free slot, the level
  stage of ST = 1); with the sorter's checker left out of the build, the test-chip run fails
  at cycle 74 on the NC loop's checker (``vtm_kb_nc_chk`` ``a_head_src``).

Faults added or rewritten with this release's area work, each run once on a copy (``make
mutant-<id>``) and not in a second drawn run: ``tb04`` (wrapped lanes at the first row's word)
killed by ``tb_tilebuf``, ``tb05`` (replay lanes from one row RAM) by ``tb_tilebuf_y``,
``cm07`` (the masked RAM's write mask ignored) by its depth-48 cell test, ``di01`` rewritten
for the distributor's R RAM (the vector-0 condition dropped: R written and a tile counted by
every vector) killed by ``tb_dist_random``, ``rp03`` (the replay's carry network skipping
every other node) by ``tb_replay_random``, ``ln01`` rewritten on the sorter's hand-over slot by
``tb_lane_sizes``. ``di02`` (a lane chosen only when it holds all its credits) survives
``tb_dist_rate`` on this RTL and on the RTL before the distributor's change: the test's rate
check does not see the lane choice.

Re-check of the table on the RTL of 10d4e32 (``make mutants-check``: every row's old text on
exactly one line of its file). The rows whose line had moved since the row was last written
were run again, each on a copy (``dv/scripts/vtm_mutants.py run``, the rules above; the
top-level and lane builds of a copy under the lock settings of ``make coverage``, see below):
``di02`` killed by the new ``tb_dist_lanes`` (the distributor's lane choice, every case
required; ``tb_dist_rate`` passes on the copy). The same copy also fails ``tb_dist_random``,
``tb_dist_kill``, ``tb_dist_backpressure`` and the four ``_tc`` tests (``tb_dist_lanes_tc`` at
cycle 12): the survivor came from its row, which named ``tb_dist_rate`` only, and that test's
lanes always hold all their credits. ``di03`` killed by ``tb_dist_kill``, ``tb04`` by
``tb_tilebuf``, ``tb05`` by ``tb_tilebuf_y``, ``ro01`` by ``tb_reorder_tc_random``, ``rp01`` by
``tb_replay_random``, ``rp02`` by ``tb_replay_directed``, ``qr01`` by ``tb_qr_random``
(``tb_qr_directed`` passes), ``ln01`` by ``tb_lane_sizes``, ``ln02`` by
``tb_lane_sorter_full`` (``tb_lane_streams`` and ``tb_lane_pressure`` pass). ``ro02`` (the
reorder slot mixed with the lane number) survived its row's ``tb_reorder_tc_random``: with the
test chip's one lane the lane number is always 0 and the fault changes nothing; killed by
``tb_reorder_random`` (four lanes), now first in its row. ``ln03`` killed by
``tb_lane_sizes``. ``ln05`` (the ZF completion's empty last stage ready only with its output
ready) survived ``tb_lane_dp_hold``, and, run again with ``tb_lane_interval``,
``tb_lane_latency`` and ``tb_lane_pressure``, survived those too. By reading the RTL, the fault
only keeps an empty last stage from loading while the output is not ready (a bubble; the data
are the same); this was not shown by a proof or a test, and no test was written for it (a
survivor). The rows of
``rtl/common``, ``rtl/cdc``, ``rtl/rddma``, ``rtl/wrdma``, ``rtl/jobmgr``, ``rtl/dbg``,
``rtl/regs``, ``rtl/top`` and the other rows of the QR engine, tile buffer and replay did not
move and were not run again.

``dv/scripts/vtm_mutants.py run`` gives a copy's make the lock commands of its top-level and
lane builds (``--large-wrap``, ``--lane-wrap``; the copy's ``DV_TOP_BUILD_WRAP`` and
``TB_LANE_BUILD_WRAP``); ``make mutants`` and ``make mutant-<id>`` pass the settings of
``dv/mk/coverage.mk`` (``COV_LARGE_WRAP``, ``COV_LANE_LOCK``), so that a row whose tests are
top-level tests (``jm04``) builds its simulators under the large-build lock.

Code coverage
-------------

Target (requirements): 90 % of the lines and 90 % of the branches of every unit of ``rtl/``,
measured by Verilator line and branch coverage over the whole ``make test`` suite.

Method. ``make coverage`` builds every simulator of the suite with ``COVERAGE=1``
(``--coverage-line``; the top-level builds also carry their covergroups), runs the suite on
them and then ``make coverage-report``: ``verilator_coverage`` merges the data files (one per
unit test in ``cov-data/``, one per top-level run in its run folder) into
``report/merged.dat``, and ``dv/scripts/vtm_cov.py`` sums each point over all tests,
parameter sets and instances per unit (the folder under ``rtl/``) and per file. A line is a
source line that carries a Verilator point (a procedural block's or an arm's; a continuous
assignment carries one only for a conditional operator in it); a branch is each arm Verilator
names: every arm of an if chain (also the implicit else), every case item and both arms of a
conditional operator, whichever of its pages (``v_branch``, ``v_line``) Verilator files it
under. The report fails on a data file it cannot read, on a design file with a procedural block
and no point in the data, or with functions only and no build that read it (``no data``: a unit
no test compiled is never a pass), on an exclusion that names no point or names a point that
counted, and on a unit below the target. ``make run-coverage_selftest`` (in the suite) checks
each of these failures on a made-up two-unit tree. The two top-level coverage builds are large
builds: under ``COVERAGE=1`` each runs under ``COV_LARGE_WRAP``, the command of the machine's
large-build lock (by default ``flock`` on ``COV_LARGE_LOCK``; a machine whose large builds wait
in a queue gives its queue's command), the test chip's after the macro cell's; the lane
testbench builds take the lane-build lock. In
parts: ``make coverage-part COV_PART=units`` (every test but the top-level ones) and
``COV_PART=top`` (the top-level tests and their two builds) into the same folder, then
``make coverage-report`` on the data of both.

Exclusions (``dv/coverage/exclusions.tsv``, each row with its reason; ``report/exclusions.txt``
lists the points each removed): elaboration-time functions that only fill localparams
(``vtm_dbg_cnt`` ``mapped_set``; ``vtm_qr_bank_rd`` ``lane_masks``; ``vtm_qr_global_ctrl``
``ops_table``, ``gap_table``, ``lat_space_table``; ``vtm_qr_out_stage`` ``norm_consts``;
``vtm_qr_pkg`` ``qr_rec_mask``, ``qr_stage_ops``; ``vtm_rep_pkg`` ``rep_align``,
``rep_sched_im3``, ``rep_best_d_im1``, ``rep_latency``), the case defaults of two fully decoded
2-bit state machines (``vtm_desc_check``, ``vtm_ring_ctrl``), the elaboration-time functions of
``vtm_qr_mrot`` (``care``, ``use_a``, ``use_b``, ``slot_on``, ``lane_terms``) and the spacing arm for 0 or 1 cycles in ``vtm_qr_global_ctrl`` (the spacing is at least 15 for
every size). Two further rows were written and dropped because the report found counted points
in them: ``qr_pass_in_stage`` and ``rep_re_step`` also run at run time.

Tool limit: Verilator 5.052 never counts an arm of a function whose last statement is a
``return`` (shown on a 15-line example: an arm taken 24 times of 82 calls counted 0); the
report marks such misses "the arm ends in a return". They stay misses in the figures. For
the package functions among them, ``tb_qr_pkg_fn`` and ``tb_rep_pkg_fn`` take every arm and
check it against the reference model; :doc:`known-issues` gives, for the others, the count of
the arm derived from the function's block and fall-through counts.

Measured (``make coverage-report``, exit status 0; RTL of 10d4e32, the top-level testbench and
every ``rtl/`` file as there). The run, all with ``COVERAGE=1`` into one folder: ``make
coverage-part COV_PART=units`` (206 tests, 206 passed, among them ``tb_dist_lanes`` and
``_tc``; 202 data files, ``model_det``, ``model_qr``, ``sw_driver`` and ``coverage_selftest``
run no design), then the two top-level coverage simulators, each built alone under the
large-build lock (macro cell 3,739 s of which 1,585 s of CPU, test chip 732 s; the machine was
loaded with the other builds), then every top-level run of both configurations on them with the
arguments of the ``dv_top_test`` recipe and of ``run-top_cg_compare`` (seed, time limit,
``+verilator+rand+reset+2``, ``+verilator+coverage+file+`` in the run folder): 32 macro-cell
and 28 test-chip runs; all passed but ``top_throughput`` (the listed known failure, 2.516
cycles per vector in 10,303 cycles), which stopped without writing data. 263 data files. Then
``make coverage-part COV_PART=top`` on the same two simulators (nothing rebuilt; 34 passed,
``top_throughput`` the known failure) rewrote the top-level data: ``make coverage-report`` and
``make dv-top-coverage`` gave the same output line for line. ``make coverage`` in one call
was not run (its test-chip build would have waited in the lock queue behind the macro cell's
and the machine's other large builds); its two parts were.
``tb_qr_csd`` ran with no data-file option in its recipe (its file went to the working
directory and was moved into ``cov-data/``; the recipe now passes it). Every unit is at or
above 96.5 % of its branches and 98.6 % of its lines after the exclusions; no unit or file is
without data.

=======  =========  ========  ============================================================
unit     lines      branches  files or points below the figure
=======  =========  ========  ============================================================
cdc      100.0 %    100.0 %   (29 lines, 18 branches)
common   100.0 %    100.0 %   (278, 122)
dbg      100.0 %    99.5 %    (577, 186) missed: TRACE_DROPPED's saturation
                              (``tb_dbg_trace_sat``, not in the suite)
dist     100.0 %    100.0 %   (95, 33)
jobmgr   100.0 %    100.0 %   (731, 300)
lane     99.5 %     99.3 %    (1539, 540) ``vtm_kb_fc`` 3 arms that end in a return;
                              ``vtm_kb_row`` the ``DMUL_ALL`` arm (no shipped instance sets it)
qr       98.6 %     96.5 %    (933, 399) 7 arms that end in a return; ``vtm_qr_mrot``: the
                              ``HAS_H3`` terms, its arm in ``lane_terms`` and the case item
                              of two terms, which only ``HAS_H3`` gives (no shipped instance
                              sets ``HAS_H3``: the 3D Householder rotation is
                              ``vtm_qr_mrot3s``); not excluded
rddma    100.0 %    100.0 %   (145, 35)
regs     100.0 %    100.0 %   (198, 77)
reorder  100.0 %    100.0 %   (42, 16)
replay   99.1 %     98.0 %    (451, 148) 3 arms that end in a return
tilebuf  100.0 %    100.0 %   (278, 70)
top      100.0 %    100.0 %   (62, 5)
wrdma    100.0 %    100.0 %   (268, 85)
=======  =========  ========  ============================================================

Files below 90 % (of the files with data): ``vtm_kb_row`` 87.5 % of lines and of branches
(the ``DMUL_ALL`` arm); ``vtm_qr_mrot`` 92.3 % and 80.0 %; ``vtm_qr_pkg`` 95.9 % and 77.8 %
(``qr_pass_in_stage``'s and ``qr_sat_w``'s return arms); ``vtm_rep_pkg`` 69.2 % and 40.0 %
(``rep_re_step``'s and ``rep_conv_z``'s return arms). ``make dv-top-coverage`` on the same
top-level data (both configurations): every bin of every cover point hit but one,
``cg_err.x_err`` ``bad_desc_x_decerr`` (11 of 12; no such event in the specification, above);
the macro-cell runs alone miss also ``cg_bad`` rule 2, the G bin of 65 to 4,095 and the
interrupt x enable bin of an enable of 0, which the test-chip runs hit.

Planned
-------

- Trace events of failing jobs, aborts and the rotation replay (REP_DONE); the rotation
  replay's counters.
