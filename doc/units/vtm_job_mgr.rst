vtm_job_mgr (Job manager)
=========================

RTL folder: ``rtl/jobmgr``. This page gives the unit's contract.

Function
   NUM_RINGS descriptor rings, each with the state machine, registers and error rules of
   :doc:`../descriptor` and :doc:`../registers`. Fetches and validates descriptors, holds two job
   contexts per ring (``ctx = ring * 2 + slot``), generates tiles, dispatches them to the QR
   engines, keeps the kill mask, counts dispatched and retired vectors per context, completes
   jobs in ring order, writes status words back and sets the interrupt status.

Interfaces
   - ``vtm_fetch_cmd_t`` to the read DMA (valid/ready); ``vtm_desc_beat_t`` and descriptor data,
     ``vtm_rd_err_t`` from it (pulses).
   - ``vtm_tile_cmd_t`` to each tile buffer (valid/ready); slot-free pulses with the slot index
     back (``tb_jm_slot_free_i``, ``tb_jm_slot_free_slot_i``).
   - Tile order FIFO (``vtm_dist_order_t``: engine and kind per tile) to the distributor
     (valid/ready); record-entry free reports from it (``dist_jm_rec_free_valid_i``,
     ``dist_jm_rec_free_i``, pulses).
   - ``vtm_ctx_mask_t`` kill mask to the distributor, lanes and write DMA (level).
   - ``vtm_retire_t`` and ``vtm_status_ack_t`` from the write DMA (pulses); ``vtm_status_wr_t`` to
     it (valid/ready).
   - Ring registers, control pulses, state and interrupt events with ``vtm_regs``.

Contract
   - Descriptor fetch only into a free context of the ring; beats always accepted.
   - Tile generation by accumulating H_STRIDE, Y_STRIDE and NT * m; no multiply by a variable, no
     divide. G from 1 to 4096: per group one TILE_H tile (H and the first min(G, 4) y vectors)
     then TILE_Y tiles of up to Y_PER_TILE y vectors, all on the engine of the TILE_H tile.
   - A group of more than one tile holds a record entry of its engine (REC_DEPTH per engine):
     allocated with the TILE_H tile (lowest free index, generation bit flipped), named by
     ``hdr.rec`` and ``hdr.rec_gen`` in every tile of the group, freed by the distributor's report
     of the group's last vector or when the job context is freed with the group still open.
   - Per tile: take a free slot of the engine (round-robin among the eligible engines for a
     TILE_H tile, the group's engine for a TILE_Y tile), send the tile command, issue the H fetch
     then the y fetch(es), push engine and kind into the tile order FIFO, in that order of
     commitment. A TILE_H tile that needs a record entry waits while no engine with a free slot
     has a free entry; a TILE_Y tile waits for a slot of its engine.
   - Weighted round-robin between rings at tile granularity, WEIGHT tiles per turn (0 as 1); a
     ring whose offered tile waits for a record entry does not hold the turn while another
     ring's tile can go; a ring whose tile waits only for a slot (a TILE_Y tile for its group's
     engine, a group's opening tile while an engine has a free entry) keeps requesting and so
     keeps its turn. So the rings' tile shares are those of their weights while no ring waits
     for a record entry, and a ring with tiles and tokens is granted within the round-robin's
     bound of (NUM_RINGS - 1) * 15 tiles of other rings unless it waits for a record entry.
   - Bandwidth regulation per ring (register map, "Bandwidth regulation"): a token bucket in AXI
     data beats; a regulated ring's tile or descriptor read goes only with its tokens, a
     throttled ring takes no turn and never holds another ring; regulation off changes nothing,
     cycle for cycle.
   - A job is complete when no more of its vectors will be dispatched and its retired count equals
     its dispatched count. Completion, status write-back, CONS, DONE_COUNT and interrupt status
     in ring order.
   - Kill mask bit of a context held from the kill until the context has retired every
     dispatched vector.

Microarchitecture
-----------------

Files: ``vtm_job_mgr.sv`` (top, fetch port, input registers, kill mask), ``vtm_jm_pkg.sv``
(descriptor and tile structs, a shift-add 3 x 3 bit product), ``vtm_ring_ctrl.sv`` (one per
ring), ``vtm_desc_fetch.sv``, ``vtm_desc_check.sv`` (one per ring), ``vtm_tile_gen.sv`` (one per
ring), ``vtm_tile_disp.sv``, ``vtm_jm_rec_alloc.sv`` (record entries and open groups),
``vtm_status_arb.sv``, ``vtm_jm_bw_bucket.sv`` (token bucket, one per ring). Ring
configuration, control pulses, state and
events use the structs of ``rtl/regs/vtm_regs_pkg.sv``.

Parameters
   NUM_RINGS (1 .. 8), NUM_QR (1 .. 2), K_MAX, MOD_MAX, AXI_DW (64 or 128), SLOTS (tile slots
   per engine, 2 .. TB_SLOTS_MAX), REC_DEPTH (record entries per engine, a power of two,
   2 .. REC_DEPTH_MAX) and ORDER_DEPTH (tile-order FIFO entries; ``vtm_top`` sets
   NUM_QR * (SLOTS + 8): every slot plus the tiles past their slot in an engine and its replay),
   checked at elaboration.

Descriptor path
   A ring requests its next descriptor when it is RUNNING without a pending error, PROD differs
   from its fetch pointer and its descriptor buffer is empty. The buffer is separate from the two
   job contexts, so the next descriptor is fetched while both contexts are busy. The descriptor
   address (ring base + 64 * fetch pointer) is registered per ring; a request waits one cycle
   after the fetch pointer moved. ``vtm_desc_fetch`` takes one request per cycle round-robin
   (``vtm_rr_arb``) into a command register. Returning beats are registered once and seen by every
   ring's ``vtm_desc_check``: word w of the descriptor is in beat w / (AXI_DW/32), lane
   w mod (AXI_DW/32) (constants), so each field register is written straight from its lane with
   no multiplexer. Each validation rule depends on one word only and is evaluated as that word
   arrives; the flags accumulate. In the cycle after the last beat the buffer computes the derived
   values (NR * NT, NT * m, 3 * Y_STRIDE, 3 * NT * m, the y run flag Y_STRIDE == NR * 4) and reports
   ST_OK, ST_BAD_DESC or ST_DESC_ERR (a beat with ``err``). Beats are always accepted, so
   ``vtm_top`` ties the read DMA's ``rd_jm_desc_ready_i`` high: a ring requests a descriptor only
   while its buffer is empty and not loading, so each ring has at most one descriptor read in
   flight and a buffer waiting for all of its beats.

Job start and tile generation
   A validated descriptor starts when the ring is RUNNING without a pending error, the ring's tile
   generator is idle and the context at the allocation pointer is free; contexts are allocated
   and completed alternately (slot 0, 1, 0, ...), which is ring order. The generator copies the
   job constants and samples CTRL.LLR_INV. Per tile it computes n = min(4, vectors left, vectors
   left in the group) in one cycle, offers the tile, and on the take advances the running
   addresses by accumulation: y by n * Y_STRIDE and LLR by n * NT * m, selecting the per-job
   multiples x1, x2 (shift), x3 (precomputed) and x4 (shift); H by H_STRIDE after the group's last
   tile. No multiplier by a variable and no divide. The first tile of a group is TILE_H (its element
count includes NR * NT for H), the others TILE_Y. A ring offers at most one tile per two cycles.
   In single-step mode (ring CTRL.STEP_MODE, or a job with the descriptor's step flag in the
   tile generator) a tile is offered only with the ring's step credit, which a STEP pulse gives
   (also while no tile waits; at most one is held) and the tile's dispatch uses; the register
   map (:doc:`../registers`, CTRL, "Single-step") gives when the credit is dropped.

Dispatch
   ``vtm_tile_disp`` arbitrates between the rings with ``vtm_wrr_arb`` (WEIGHT tiles per turn). A
   ring requests from job start to its last tile, also in the cycle in which its generator
   computes the next tile, so it keeps its turn; once its tile is offered it requests only if the
   tile can go now: a TILE_H tile that closes its group (G <= 4, or the job's last vectors) needs
   an engine with a free slot, one that opens a group an engine with a free slot and a free
   record entry, a TILE_Y tile a free slot of its group's engine. A ring whose tile waits for a
   record entry drops its request while another ring's tile can go, the arbiter serves the
   others (the TILE_Y tiles that free entries among them), and the ring is served with its full
   weight at its next turn. A ring whose tile waits only for a slot keeps requesting: at its
   turn the dispatcher waits for that slot (dispatched tiles drain without further dispatch, so
   the wait ends). Before this rule such a ring dropped out too, and beside rings whose tiles
   take either engine it could lose every turn (traced in "What was run (bandwidth regulation)"
   below). The bound checker ``dv/checkers/vtm_job_mgr_disp_chk.sv`` counts, per ring, the other
   rings' tiles taken on an engine its waiting tile could use and fails above (NUM_RINGS - 1) *
   15; the count restarts when the ring's tile is taken, when the ring has no tile left, while
   it is throttled and while its offered tile waits for a record entry (a TILE_H tile that opens
   a group while no engine has a free entry), so it bounds the waits for a slot between record
   waits, as the contract does, not their sum across them. ``+JM_DISP_TRACE=<ring>`` prints the
   ring's waits (head tile kind, context, group engine, free slots and entries per engine,
   whether it could go, whether the pointer was at it, the taking ring and engine). The granted
   ring's tile is taken
   when the issue register is free and the tile-order FIFO (``vtm_fifo``) has room. The engine of
   a TILE_H tile is chosen round-robin among the eligible engines (``vtm_rr_arb``, advanced per
   TILE_H tile); a TILE_Y tile goes to its group's engine. Slots: a free bit per slot and engine,
   the lowest free one is taken, the tile buffer's report sets it again; tiles of the two kinds
   leave a tile buffer out of command order, so the report names the slot. At the take the slot
   is consumed, the record entry allocated or looked up (below) and written into the tile's
   header, and engine and kind are pushed into the tile-order FIFO. The issue register then sends
   the tile command (``jm_tb_cmd_valid_o[e]``, shared ``jm_tb_cmd_o``) and, once it was taken,
   the fetch commands one per cycle: H (TILE_H only), then one y run fetch or one fetch per y
   vector (address stepped by Y_STRIDE, element by NR). A tile occupies the issue register for 2
   (TILE_Y, y run) to 6 cycles plus one idle cycle, and a ring offers a tile every two cycles at
   most: one tile every 3 to 7 cycles, against one tile per 10 cycles at the macro-cell's
   throughput target (three tiles per twelve vectors at 2.5 cycles per vector).

Slot reservation (tried, not in the design)
   A variant in which a ring waiting at its turn only for a slot reserves the engines its tile
   can use while tiles for the other engine go outside the weighted turns (the grant and the
   turn's count stay; the holder's tile goes first whenever it can) was built and run on the
   macro cell. With such tiles taken from any other ring, every one of them would be a run of
   tile commands shorter than its ring's WEIGHT, which ``top_bw_share`` fails (its turn
   check), so they were taken only from the ring that took the last tile (its run goes on).
   ``tb_jobmgr_*`` (14 tests) passed with it (one tile outside the turns in ``jm_starve``, none
   in the others), and a copy giving such tiles priority over the holder failed ``jm_starve``,
   ``jm_starve`` (test chip) and ``jm_wrr`` on ``vtm_job_mgr_disp_chk``'s bound (106 of 105, 16
   of 15). ``make run-top_bw_share`` (macro cell, seed 131) failed: in window B ring 7, whose
   turn precedes ring 0's, took 300 of the unregulated rings' 1,548 tiles (share 258, limit
   1.05 x 258 + 12); in window A the unregulated rings took 1,580 tiles, against 1,579 without
   the variant: the tile slots bound the total, so the tiles taken outside the turns were
   taken from the other rings' turns. In ``top_throughput`` (10,303 cycles, fails on its rate
   as listed), ``top_latency`` (worst 596 cycles), ``top_qr_interval``, ``top_e2e_4x4_qam64``
   and ``top_random_jobs`` (these pass) no tile was taken outside the turns (a counter bound in
   the build folder), so they ran as without the variant. The dispatch keeps the rule above.

Bandwidth regulation (``vtm_jm_bw_bucket``)
   One token bucket per ring. Its level is BW_BURST_W (16) whole and BW_FRAC_W (16) fraction bits
   of an AXI data beat, unsigned, never negative and never above BURST; BW_LEVEL reads it.

   Ports (one instance per ring, parameter AXI_DW 64 or 128; every input is a level of the core
   clock domain unless named a pulse; widths from ``vtm_pkg`` and ``vtm_jm_pkg``):

   ====================  =====  =================================================================
   Port                  Width  Meaning
   ====================  =====  =================================================================
   clk_i, rst_ni         1      core clock, active-low asynchronous reset (regulation off, full)
   cfg_en_i              1      BW_RATE.EN of the ring (from ``vtm_regs``, registered here once)
   cfg_rate_i            17     BW_RATE.RATE, Q1.16 beats per cycle (registered here once)
   cfg_burst_i           16     BW_BURST in beats; caps the next level directly
   tile_valid_i          1      the ring's tile generator offers a tile
   tile_bw_h_i           5      beats of the offered tile's H fetch (0 for a TILE_Y tile)
   tile_bw_y_i           5      beats of its y fetches
   tile_bw_llr_i         5      beats of its LLR bytes
   tile_bw_status_i      1      1: the tile is its job's last and the job writes its status
   tile_take_i           1      pulse: the dispatcher takes the offered tile (charged)
   desc_req_i            1      the ring controller requests a descriptor read
   desc_take_i           1      pulse: the descriptor arbiter takes the request (charged)
   tile_ok_o             1      the offered tile may go (always 1 with regulation off)
   tile_wait_o           1      the offered tile's first cycle, its eligibility not yet known
   desc_ok_o             1      the descriptor request may go (always 1 with regulation off)
   throttled_o           1      registered: regulation on, an item offered and too few tokens
   level_o               32     the level, Q16.16 beats (BW_LEVEL)
   ====================  =====  =================================================================

   Timing: the level of cycle t + 1 is the level of t plus the refill, minus the charges of the
   takes in cycle t - 1, capped at cfg_burst_i; the fraction's carry reaches the whole beats one
   cycle after the refill that makes it. tile_ok_o, desc_ok_o and throttled_o are flops computed
   from the level of the cycle before; EN and RATE act one cycle after they reach the inputs,
   BURST in the same cycle. The bound checker ``vtm_job_mgr_bw_chk`` (``dv/checkers``) binds to
   every instance.

   - Costs. The tile generator computes the parts of each tile's cost with the tile, in the
     cycle it computes the tile's size, and registers them with the tile (``vtm_jm_tile_t``
     fields ``bw_h``, ``bw_y``, ``bw_llr``, ``bw_status``): beats(H address, 4 * NR * NT) for a
     TILE_H tile; the y run's beats, or the sum of the per-vector fetches' beats, whose offsets
     within a beat come from the low address bits of y + j * Y_STRIDE (the per-job multiples of
     Y_STRIDE give them, no multiplier); beats(LLR address, n * NT * m) with n * NT * m from the
     per-job multiples; and one beat for the status write of a job's last tile with the
     write-back flag. beats(a, n) = ((a mod B) + n + B - 1) / B by shift and add
     (``vtm_bw_beats``, ``vtm_jm_pkg``). The bucket adds the four parts. A descriptor read costs
     64 / B beats.
   - Level. Per cycle the fraction adds RATE's 16 fraction bits; its carry is added to the whole
     beats in the next cycle (a delay of one cycle, never a loss), with RATE's integer bit and
     minus the charges taken in the previous cycle (registered: the take is a late signal); the
     sum is capped at the BURST register, where the fraction is dropped. With EN = 0 the level
     is held at BURST. The whole-beat path is a 16-bit sum of four terms and a compare, one
     cycle; the charges and the eligibility are registered.
   - Eligibility. Registered from the level: a tile is eligible when its cost is at most the
     level's whole beats; a descriptor read when its cost plus the largest tile cost of the
     configuration (23 beats at 128 bits, 39 at 64 bits) is at most the level. The margin lets
     a tile and a descriptor read of the ring be taken in the same cycle, and covers the charge
     not yet in the level when an eligibility is computed; a ring's tile takes are at least
     three cycles apart (the generator computes one cycle between tiles, the eligibility takes
     one more). BW_BURST_MIN (64) is above a descriptor plus the largest tile, so a full bucket
     pays for any item, and a lower BURST (which caps the level at once) can never make a stale
     eligibility overspend. The bound checker keeps the register map's bucket as a shadow and
     checks that it never goes negative, that the design's tokens are never above it and at
     most two cycles' refill plus two beats below it.
   - Dispatch. ``vtm_tile_disp`` takes ``tile_bw_ok`` (eligible, or regulation off) and
     ``tile_bw_wait`` (the tile's first offered cycle, its eligibility not yet registered): a
     tile that is not eligible is one that cannot go, so the ring drops its request while
     another ring's tile can go, and the other rings take its turns; in the waiting cycle the
     ring keeps its turn, as it does while its generator computes a tile. The descriptor
     request goes to ``vtm_desc_fetch``'s arbiter only while eligible. With regulation off both
     are 1 and 0, and dispatch is exactly that of the design without regulation. A regulated
     ring's tile waits one cycle more than an unregulated one (the registered eligibility), and
     its descriptor read one cycle.
   - Throttled (``jm_dbg_throttled_o``, registered): regulation on and a tile offered or a
     descriptor request, and the level below that item's threshold. The debug unit counts it
     (THROTTLED) and traces its changes (THROTTLE).
   - Nothing already dispatched is held: fetches, tiles and status writes in flight are never
     looked at. DRAIN, ABORT, single-step and errors act on the ring controller and the tile
     generator as for any ring; an aborted or failed job's tiles that were not dispatched are
     never charged; in single-step mode a tile is offered only with its step credit and then
     needs its tokens as well.
   - A BW_RATE or BW_BURST write applies within two cycles of the register file's update; the
     level is kept (a lower BURST caps it).

Record entries (``vtm_jm_rec_alloc``)
   Per engine a free bit vector and a generation bit per entry (reset: all free, generation 0).
   The lowest free entry (``x & -x``) of each engine and its next generation are offered to the
   dispatcher; a TILE_H tile that opens a group takes the one of its engine, clearing the free
   bit and flipping the generation, and the entry, engine and generation are kept for the tile's
   job context (an open flag per context). The TILE_Y tiles of the context take them from there.
   The group's last tile (``group_last``) clears the open flag; its entry is freed by the
   distributor's report. A context freed by its ring (completed, or killed and discarded: every
   tile it dispatched has retired) with its open flag set frees the entry itself: a job aborted
   or failed in the middle of a group, whose last tile was never dispatched, leaks no entry. The
   three events never name the same entry in one cycle. Deadlock freedom: every dispatched tile
   depends only on older tiles (its record comes from its group's older TILE_H tile, the
   distributor takes tiles in dispatch order), so dispatched tiles always drain and free their
   slots; an entry is held only by a group whose TILE_H tile was dispatched, whose remaining
   tiles need no entry, only slots of its engine; so the group completes and its entry returns,
   and a ring waiting for an entry does not hold the turn meanwhile.

Fetch port
   Descriptor commands have priority over tile commands (at most one per job, and on the
   single-vector latency path), except over a tile command already offered and not yet taken,
   which keeps the port until it is taken, so an offered command never changes while it waits;
   a ``vtm_skid`` registers the port in both directions.

Completion
   Retire pulses, read-error pulses and status acknowledges are registered once and seen by every
   ring. Each context counts dispatched minus retired vectors (21 bits; added at the tile take,
   subtracted at the retire). The head context is complete when it has no tile left (or was
   killed) and the count is zero. Then, per ring: the status write request (if the write-back flag
   is set) goes through ``vtm_status_arb`` (round-robin, one output register); after the
   acknowledge (or at once) CONS advances, DONE_COUNT increments and JOB_DONE is raised for ST_OK
   with the interrupt flag. The status word address is the job's descriptor address, kept in its
   context, plus 56. One status write per ring is in flight at a time.

Errors, drain and abort
   Implemented as in :doc:`../descriptor`. The failing context's status takes the first error
   (ST_RD_ERR or ST_WR_ERR; ERR_ADDR from ``vtm_rd_err_t.addr`` or ``vtm_retire_t.addr``); a
   younger context of the ring is killed and discarded (no write-back, CONS stays at it); the
   descriptor buffer is dropped. A failed status write halts the ring with the status word address.
   The state stays RUNNING or DRAINING until every context is free, no descriptor read is
   outstanding and no completion is in progress, then HALTED. ABORT kills every busy context
   (ST_ABORTED) and ends in STOPPED with ERR_CODE ST_ABORTED. DRAIN and ABORT drop a descriptor that
   is fetched but not yet in a context; the fetch pointer is set to CONS when the ring is started
   again. A ring leaves IDLE, STOPPED and HALTED only on ``enable_set``, the start command, which
   ``vtm_regs`` never sends together with ``drain_req``, ``abort_req`` or ``step_req``. JOB_ERR
   is raised when the ring reaches HALTED or an abort completes. A killed context's generator
   stops in the cycle after the kill; tiles already dispatched flow on and retire.

Kill mask
   Bit ring * 2 + slot is the registered "busy and killed" flag of the context: set from the cycle
   after the kill until the context is freed.

Latency (cycle count of the design, with a read DMA that takes every command at once)
   Register request of the PROD write to the descriptor fetch command valid at the port:
   4 cycles. Last descriptor beat to the first H fetch command valid at the port: 8 cycles.

What was run (record entries and TILE_Y dispatch)
   Verilator -Wall, slang and the Yosys elaboration with ``vtm_job_mgr`` as the top: clean. The
   bound checker (``dv/checkers/vtm_job_mgr_chk.sv``) keeps a shadow of the allocated entries
   and open groups: no entry allocated twice, every TILE_Y tile on its group's engine, entry and
   generation, single-tile groups without an entry, every free report for an allocated entry of
   a closed group.
   Top-level tests at the previous sizes (SLOTS 8 in both configurations, a QR queue of four
   tiles), fixed seeds of ``dv/mk/dv_top.mk``: ``make
   run-top_e2e_4x4_qam64``, ``run-top_replay_random``, ``run-top_replay_abort``,
   ``run-top_replay_rd_err``, ``run-top_replay_store_full``, ``run-top_random_jobs``,
   ``run-top_errors``, ``run-top_backpressure``, ``run-top_unaligned``, ``run-top_reset_traffic``
   and ``run-top_rand_init`` pass on both configurations; ``run-top_latency`` passes. ``run-top_throughput`` compares all
   4,096 vectors and fails on its rate (3.257 cycles per vector, :doc:`../performance`);
   ``run-top_qr_interval`` failed then on four tiles taken 42 to 47 cycles after the previous
   one (it passes since the QR engine's admission change).
   At the present sizes (SLOTS 12 macro-cell, 14 test chip, six-tile QR queue) Verilator
   -Wall and slang are clean; the top-level tests have not been run at them yet.

What was run (bandwidth regulation)
   Verilator -Wall, slang and the Yosys elaboration (``make lint``, ``make elab``): clean with
   the token buckets in every configuration top. ``make run-tb_jobmgr_bw`` and
   ``run-tb_jobmgr_bw_tc`` (test ``jm_bw``: beats charged, counted at the unit's ports by the
   register map's rule, never above BURST plus the rate written; an unregulated ring beside a
   throttled one within 10 % of its time alone; a rate raised at run time; DRAIN and ABORT of a
   throttled ring) pass, and so do the other ten job manager tests of ``dv/mk/tb_jobmgr.mk``.
   A copy of the design whose bucket never charges a tile (``pend_tile_q`` held at 0) fails
   ``jm_bw``: the bound checker's ``a_no_token_created`` stops it, and with the checker left out
   the test's own bound fails it (69 beats dispatched, 65 allowed, at cycle 424).
   Top-level tests of the regulation (``dv/mk/dv_top_bw.mk``), on this design:
   ``run-top_bw_drain_abort`` passes on both configurations (it failed before on the
   unregulated ring 1's RING_DONE bit: the test environment compared the interrupt events of
   every ring at a checkpoint that waited for ring 0 only, while ring 1's job, complete in the
   untimed system model since its doorbell, was still running in the design; the RTL's
   RING_DONE is the register map's. A checkpoint now compares a ring's events only once the ring
   has completed what the model predicts, and carries them until then; events still carried at
   the end of a test fail it). ``run-top_bw_step_err`` (test chip) tests single-step, a bad
   descriptor and a read error on a throttled ring. ``run-top_bw_share`` failed on the macro cell
   before the dispatch change above: ring 0, regulated, G = 12, got no tile in windows A and B
   beside six backlogged unregulated rings with single-tile groups although it held its tokens.
   Trace (``+JM_DISP_TRACE=0`` on the macro-cell simulator of that design, seed 131, the
   arguments of ``make run-top_bw_share``): ring 0 took 19 tiles in cycles 2,189 to 2,250 (its
   BURST), one at 2,585, then none until cycle 53,510, after regulation was turned off; its
   THROTTLED cycles (533) all lie before cycle 5,000. From 2,585 on its offered tile was one and
   the same TILE_Y tile (context 0, not the group's last, group engine 1), with its tokens, while
   4,053 tiles of other rings were taken. Of the 3,951 taken in cycles 4,200 to 53,600, 1,975
   took a slot of engine 1 while ring 0's tile could go (ring 0 requesting, the pointer at
   another ring), 1,647 a slot of engine 0 while it could not, and 329 were taken at ring 0's
   turn (the pointer at ring 0): at every one of them engine 0 had one free slot and engine 1
   none, so ring 0's tile could not go, it dropped its request and the next ring took engine 0's
   slot. The slots are the bottleneck (one free slot at a time, taken at once) and the traffic
   is periodic, so ring 0's turn never met a free slot of engine 1: a liveness defect of the
   dispatch, against the deadlock-freedom argument of "Record entries" above, which assumes that
   a group's TILE_Y tile eventually goes. The progress checker (then with a bound of 218, twice
   the present one plus 8) fails on that design at 16.8 us of simulated time (219 other tiles on
   engine 1 while ring 0 waited; the count reached 3,898), and it stops the test run without the
   trace there. With the change a tile that waits only for a slot keeps its ring's request. On
   this design (macro cell and test chip built in the build folder, the fixed seeds of the make
   targets): ``run-top_bw_share`` passes on both (macro cell: ring 0 203 beats in A, 499 in B;
   with the trace its waiting tile saw at most 10 other tiles on an engine it could use, bound
   105), and so do ``run-top_random_jobs``, ``run-top_replay_random``, ``run-top_ring_drain``
   (both) and ``run-top_latency`` (worst 602 cycles); ``run-top_throughput`` gives 10,310 cycles
   at the lanes as before (one ring: the rule changes nothing there) and fails on its rate as
   before; ``run-top_ring_wrr``, ``run-top_bw_drain_abort`` (both) and ``run-top_bw_step_err``
   pass. ``make run-tb_jobmgr_*`` (14 tests) and ``run-tb_jm_bucket_*`` pass. Not run:
   ``run-top_cg_compare`` and the other top-level tests. The unit test ``jm_starve`` (``make
   run-tb_jobmgr_starve``, ``_tc``: a G = 12 ring beside single-tile rings with the tile model's
   engines paced at one read-out per 16 cycles, then ring 0 regulated at 1 % and ring 1 at rate
   0) passes on both designs: the unit's tile model does not reproduce the top level's periodic
   slot pattern, so it is a progress test of the rule, not a test of this defect.
   Regulation off against no regulation: a copy whose buckets are always eligible and never
   charge, and the product with regulation off, give identical logs in ``make
   run-top_throughput`` (10,310 cycles for 4,096 vectors at the lanes), ``run-top_latency``
   (worst 602 cycles) and ``run-top_qr_interval`` (:doc:`../known-issues`).
   Broken copies in the build folder: ring 1's RING_DONE bit never set (``vtm_regs``) fails
   ``top_bw_drain_abort`` and ``top_bw_step_err`` on the test chip ("ring 1: RING_DONE bit seen
   0, model 1"); a STEP written while the credit is held giving a second credit
   (``vtm_tile_gen``, with the job manager's bound checker left out, since it catches this too)
   fails ``top_bw_step_err`` ("2 tiles on one held credit"); WEIGHT ignored in
   ``vtm_wrr_arb`` fails ``top_bw_share`` on the macro cell on the shares of the WEIGHT 3 and
   WEIGHT 1 rings and, for every ring of WEIGHT 2 or 3, on its turns (all 267 shorter than
   WEIGHT in window A; the WEIGHT 2 rings' shares pass). A copy of ``top_bw_drain_abort`` that
   waits for ring 1 at the end without a checkpoint fails on the carried events ("ring 1:
   interrupt events (model 1/0, seen 0/0) not checked").
