vtm_rz_dist (R/z distributor)
=============================

RTL folder: ``rtl/dist``. This page gives the unit's contract.

Function
   Merges the QR engines' and the rotation replays' outputs in tile dispatch order, gives each
   vector its global sequence number and reorder slot, and sends R, z and the tag to a lane. It
   keeps the R of every group of more than one tile for the group's TILE_Y vectors and reports
   the group's end to the job manager.

Interfaces
   - ``vtm_qr_vec_t`` from each QR engine, ``vtm_rep_vec_t`` from each rotation replay
     (valid/ready).
   - Tile order FIFO (``vtm_dist_order_t``: engine and kind per tile) from the job manager
     (valid/ready).
   - ``vtm_rec_free_t`` record-entry free report to the job manager (pulse).
   - ``vtm_lane_in_t`` to each lane (credit); credit pulses from each lane.
   - Free-slot indication of the output reorder buffer.
   - ``vtm_ctx_mask_t`` kill mask (level).

Contract
   - Sends the vectors of the tile named by the head of the tile order FIFO, from the engine's QR
     output for TILE_H and from its replay for TILE_Y; pops the FIFO after the tile's last vector.
     Up to one vector per cycle, also from one tile to the next and from a TILE_H tile to a
     TILE_Y tile.
   - R of a TILE_H tile that opens a group (``group_last`` = 0) is stored at (engine,
     ``hdr.rec``) when its vector 0 arrives and sent with every TILE_Y vector of the group; R
     travels with every vector.
   - The last vector of a group's last TILE_Y tile raises ``dist_jm_rec_free_valid_o`` for one
     cycle with the engine and entry.
   - Sequence number from one 16-bit counter, incremented per vector; reorder slot = low
     log2(REORDER_DEPTH) bits; a vector is sent only when a reorder slot is free.
   - Sends to a lane that holds all its credits (round robin among such lanes), else to one that
     holds a credit (round robin); credits initialised to the lanes' input FIFO depth.
   - ``tag.killed`` set when the context's kill mask bit is set or the tile carries a read error.

Microarchitecture
-----------------

File: ``rtl/dist/vtm_rz_dist.sv``; file list ``rtl/dist/dist.f``. Parameters NUM_QR
(1 .. QR_LIMIT), REC_DEPTH (record entries per engine, a power of two, 2 .. REC_DEPTH_MAX),
NUM_LANES (1 .. LANES_LIMIT), LANE_DEPTH (the lanes' input FIFO depth, at least 1) and
REORDER_DEPTH (a power of two, 2 .. REORDER_LIMIT), checked at elaboration. Assertions:
``dv/checkers/vtm_rz_dist_chk.sv``, bound by ``vtm_rz_dist_bind.sv``.

Ports
   - ``clk_i``, ``rst_ni`` (in): core clock, asynchronous active-low reset
   - ``jm_dist_order_valid_i`` (in): tile-order FIFO head valid
   - ``jm_dist_order_ready_o`` (out): ready while the two-entry order queue at the input has
     room; the queue's head is popped with the tile's last vector
   - ``jm_dist_order_i`` (in): ``vtm_dist_order_t``, engine and kind of the next tile
   - ``qr_dist_valid_i[NUM_QR]``, ``qr_dist_ready_o[NUM_QR]``, ``qr_dist_data_i[NUM_QR]``:
     ``vtm_qr_vec_t`` per engine; ready while the engine's input queue has room
   - ``rep_dist_valid_i[NUM_QR]``, ``rep_dist_ready_o[NUM_QR]``, ``rep_dist_data_i[NUM_QR]``:
     ``vtm_rep_vec_t`` per replay; ready while the replay's input queue has room
   - ``dist_jm_rec_free_valid_o`` (out), ``dist_jm_rec_free_o`` (out, ``vtm_rec_free_t``): pulse
   - ``kill_mask_i`` (in): ``vtm_ctx_mask_t`` (level)
   - ``rob_dist_free_i`` (in): pulse: one reorder slot freed
   - ``dist_lane_valid_o[NUM_LANES]`` (out): vector strobe per lane (one-hot or zero, credit-based)
   - ``dist_lane_data_o`` (out): ``vtm_lane_in_t``, shared by all lanes
   - ``dist_dbg_no_credit_o``, ``dist_dbg_no_slot_o`` (out): status for the debug counters
     (levels): the next vector is there and waits for a lane credit, or for a reorder slot
   - ``lane_dist_credit_i[NUM_LANES]`` (in): pulse per lane: one input FIFO entry freed

Input queues
   Each engine's QR vectors go into a queue of six tiles (24 entries of header, index, flags and z)
   and, with vector 0 of each tile, its R into the engine's R RAM (below), at most six tiles at a
   time (a count of queued TILE_H tiles, less one with each tile's last vector); each replay's
   vectors into a queue of two tiles (8 entries). The queues take vectors whatever the head of the
   tile order is. Reason: a group's TILE_Y vectors come out of its replay about the replay's latency
   (129 cycles) after the group's record, and the record leaves the QR engine only once the engine's
   output stage is free. Without the QR queue the engine would hold the group's TILE_H tile (and the
   next record) until the distributor sends it, and each engine would pass one group per record-to-
   replay-output time (about 130 cycles per 12 vectors at G = 12). With it, records leave at the
   engine's pace and the replay works ahead; the replay queue lets a replay finish its vectors while
   the distributor still sends the other engine's group, so a TILE_Y tile then leaves at one vector
   per cycle instead of the replay's one per four. Six tiles, not four: at the engine's full rate
   (one tile per 39 cycles, 4 x 3 tiles one per 29) the tiles that follow a group's TILE_H tile
   arrive while its TILE_Y tiles are still in the replay (about 129 cycles plus 16 per tile), and a
   four-tile queue filled and held the engine past its 40-cycle interval (``make
   run-top_qr_interval`` with four tiles, :doc:`../known-issues`). Six is the estimate of
   :doc:`../performance`; it has not yet been measured.

Storage of the queues
   The QR queue (24 x 254 bits) and the replay queue (8 x 254 bits) of each engine are
   ``vtm_fifo_ram`` cells (``rtl/common``): a two-entry flop stage (the head, which is the
   output register, and one entry behind it), then the read data of a ``vtm_ram_1r1w`` (which
   holds until the next read: one entry), then the RAM's DEPTH - 3 entries (21 x 254, 5 x 254).
   A push goes into the flop stage when nothing is in the RAM or its read data and the stage
   has room, else into the RAM; the read data moves into the stage when it has room, and the
   RAM is read whenever its read data is free or moves on. out_valid, out_data, in_ready and
   the fill level come from flops, and at its ports the cell is the same cycle for cycle as the
   flop ``vtm_fifo`` of the same depth: one cycle from a push to the head, one push and one pop
   per cycle, ready while fewer than DEPTH entries are held. The tile-order queue (two entries
   of engine and kind) stays a ``vtm_fifo``. Shown by ``make run-common_fifo_ram_d5``, ``_d6``,
   ``_d8`` and ``_d24`` (the cell against a queue model and a ``vtm_fifo`` in lockstep, with its
   bound checker ``dv/common/vtm_fifo_ram_chk.sv``). In the layout flow the wrapper maps an
   array over 4,096 bits to register-file macros: the QR queue's RAM (5,334 bits) becomes six
   fakeregfile_32x46 columns per engine; the replay queue's RAM (1,270 bits) stays in flops.

R RAM (per engine)
   One ``vtm_ram_1r1w`` of REC_DEPTH + 8 words of ``vtm_rmat_t`` per engine (16 x 512 bits in the
   macro cell): words 0 .. REC_DEPTH-1 are the group entries, addressed by ``hdr.rec``; words
   REC_DEPTH .. REC_DEPTH+7 a FIFO region (write and read pointers of three bits) for the R of
   the groups of one tile (``group_last`` = 1 on a TILE_H tile, whose ``rec`` is zero and names
   no entry). Written when vector 0 of a TILE_H tile is taken at the engine's input (only the
   engine's own vector 0 writes it: one write port suffices): at ``hdr.rec`` for a tile that
   opens a group, at the FIFO region's write pointer otherwise. Read when a vector is sent (at
   most one vector per cycle, so one read port suffices): a TILE_Y vector and a vector of a
   group-opening tile at ``hdr.rec``, a vector of a group of one tile at the FIFO region's read
   pointer, which advances with that tile's last vector. Why the writes never meet a read still
   due: a vector is sent at least one cycle after it was taken (the queue's latency), so the
   read of a tile's R comes after its write; an entry ``rec`` is given to a new group only after
   the job manager has freed it, which it does on this unit's free report (after the previous
   group's last vector was sent) or when the owning job context is freed, after every vector of
   the job has retired; the FIFO region holds eight entries, and at most six tiles are queued
   (the ready above), so a queued entry is never overwritten. The checker (below) asserts the
   count and the pointers against a shadow built from the ports, and that the RAM never reads
   the word it writes in a cycle. This replaces, per engine, the six-entry R-word queue (a
   ``vtm_fifo_ram`` of 512-bit words: 3,072 flops with its stage, RAM part and read data, the
   RAM part below the flow's 4,096-bit limit) and the shared R store (one RAM of NUM_QR x
   REC_DEPTH words, written at the send of vector 0); the ready of each QR input is the same
   cycle for cycle (a vector 0 is taken while fewer than six tiles are queued). In the layout
   flow each engine's R RAM (8,192 bits) is twelve fakeregfile_32x46 columns.

Area
   ``make syn-unit UNIT=vtm_rz_dist`` (synthesis and floorplan, the unit's default parameters:
   NUM_QR 2, REC_DEPTH 8, NUM_LANES 4, LANE_DEPTH 2 as in the macro cell, but REORDER_DEPTH 64
   where the macro cell has 128, which changes only the reorder credit counter's width). Budget:
   40,000 cells plus RAM macros.

   =================================== ======= ====== ================= =======================
   design                              cells   macros flops (synthesis) WC setup, BC setup (ps)
   =================================== ======= ====== ================= =======================
   flop FIFOs (vtm_fifo), 8b79d2c      123,497 12     23,810            +598.6, +736.8
   RAM-backed queues (vtm_fifo_ram)    64,391  24     12,873            +265.8, +744.1
   R RAM per engine (this page)        35,127  36     6,311             +29.8, +730.3
   =================================== ======= ====== ================= =======================

   The first two rows are the runs recorded before (:doc:`../synthesis`; the second was the
   flat run, ``make syn-unit UNIT=vtm_rz_dist``, no cells per submodule). The third is ``make
   syn-unit UNIT=vtm_rz_dist SYN_UNIT_HIER=1`` on this design (cells after the floorplan; the
   flow's report counts 33,654), within the budget. By submodule (the flow's report): QR
   queues (``vtm_fifo_ram``) 3,063 each, their RAMs 6 macros each; replay queues 3,239 each
   plus their RAMs in flops 6,902 and 6,930; R RAMs 12 macros each; the distributor itself
   (order queue, selection, credits, tags, read stage, output register) 7,174. Worst WC setup
   path: the order queue's head (engine) to an R RAM's read address (depth 14). Before the
   run, from the Yosys elaboration (read, proc, flatten, ``memory -nomap``), state bits in
   flops, counting the arrays of 4,096 bits or less that the layout flow keeps in flops: 13,829
   on the RAM-backed-queue design and 7,685 on this design.
   Macros of this design: per engine twelve fakeregfile_32x46 columns for the R RAM (16 x 512 bits)
   and six for the QR queue's RAM, 36 in all; the shared R store (twelve) is gone. What stays in
   flops: the replay queues (8 x 254 bits per engine; their RAM part, 5 x 254 bits, is below the
   flow's limit), the QR queues' two-entry flop stages and the read stage and output register. A
   replay queue cannot share a RAM with the QR side or the other engine's replay without a second
   write port (their vectors arrive in the same cycles), and a deeper one would change the ready the
   unit tests' cycle-level model checks; these were not changed.

Operation
   The head of the tile-order FIFO selects the engine and the queue (QR or replay); that
   queue's vectors are taken in order until the one with ``last``, which pops the FIFO entry, so
   tiles leave in dispatch order and the next tile's first vector follows in the next cycle. A
   vector is sent when a reorder slot is free (a ``vtm_credit_cnt`` of REORDER_DEPTH, taken per
   vector, returned by ``rob_dist_free_i``) and some lane holds a credit (one ``vtm_credit_cnt``
   of LANE_DEPTH per lane, returned by its credit pulse). The lane: a ``vtm_rr_arb`` over the
   lanes whose count is LANE_DEPTH (nothing queued for them or on the way), or over the lanes
   with a credit when there is none such; the arbiter advances with every vector sent. The tag
   is built in the same cycle: ``seq`` from a 16-bit counter (the reorder slot is its low bits),
   ``llr_addr`` = the header's ``llr_addr`` for vector 0 and the previous vector's address +
   ``llr_bytes`` after it (an accumulator, no multiply), ``vec_index`` = ``vec_first + vec``,
   ``job_last`` = header ``job_last`` and ``last``, ``killed`` = kill-mask bit of the context or
   the tile's read error.

Lane choice
   The lowest-index lane with a credit, the earlier rule, starved three of the four lanes in
   ``make run-top_throughput``: with the 64 reorder credits all in use, each freed slot let one
   vector go, lane 0 had its credit back first (it pops every 10 cycles at K = 10) and took it,
   so runs of about ten consecutive sequence numbers queued in lane 0 while lanes 1 to 3 were
   idle, and the in-order release of the reorder buffer then advanced one vector per 10 cycles;
   the lanes took 4,096 vectors in 13,278 cycles (3.242 per vector), and the distributor
   waited for a reorder slot in 8,987 of those cycles (per-cycle trace of the distributor, the
   lane strobes and credits, and the reorder frees). A lane that holds all its credits starts
   the vector at its next intake, and the round robin spreads consecutive sequence numbers over
   the lanes instead of queueing them behind one another in one lane.

Read stage
   The send cycle registers the lane strobe, the engine and the payload without R (read stage)
   while the engine's R RAM reads; the next cycle takes R from that RAM, for every vector, into
   the output register (before, only TILE_Y vectors took R from a RAM and TILE_H vectors
   carried it through the read stage, 512 more flops).

Record-entry free report
   Registered: the cycle after the last vector of a TILE_Y tile with ``group_last`` is sent,
   with the engine and ``hdr.rec``. The job manager frees the entry; a later group may then
   overwrite the stored R (it writes with its own vector 0 when it arrives, after this group's
   last read).

Latency and throughput
   Four cycles from a source handshake to the lane strobe (queue, send register, R RAM read
   stage, output register); one vector per cycle, also across tile boundaries and from TILE_H to
   TILE_Y. The send register puts the R RAMs' read enables and address on flops: without it the
   address ran from the order queue's head through the source selection to every read-address
   pin of both engines' RAMs in the send cycle, and ``make synth`` (unplaced, before any
   buffering) timed it at -408.7 ps at the slow corner (72 endpoints, all of them those pins).

Lane credit loop
   A vector sent in cycle t reaches the lane's input FIFO at t + 4; the lane's credit pulse for
   a pop returns and is usable two cycles after the pop, and a replacement sent then arrives
   four cycles later: six cycles from a pop to the next vector in that FIFO. With LANE_DEPTH 2
   a lane that takes one vector per 4 cycles or more (every K) still holds one vector when it
   pops, and its replacement arrives 6 cycles later, before the pop after next (8 cycles): the
   credit loop never starves a lane, so LANE_DEPTH stays 2 (the estimate of this page, not a
   measurement).

Checked
   The checker keeps its own model of every lane's credits and of the reorder slots in use,
   checks the handshakes of the order input, every QR and replay output, the order pops, the
   record-free report (one cycle after a group's last vector, with its entry), one-hot lane
   strobes and consecutive sequence numbers. Verilator -Wall, slang and the Yosys elaboration
   with ``vtm_rz_dist`` as the top: clean.
   With the lane choice above and 128 reorder entries in the macro cell (SLOTS 12 macro cell,
   14 test chip, six-tile QR queue), fixed seeds of ``dv/mk/dv_top.mk``: ``make
   run-top_e2e_4x4_qam64``, ``run-top_replay_random``, ``run-top_replay_store_full``,
   ``run-top_replay_rd_err``, ``run-top_replay_abort``, ``run-top_random_jobs``,
   ``run-top_ring_wrr``, ``run-top_ring_drain``, ``run-top_backpressure`` and
   ``run-top_dbg_counters`` pass on both configurations, ``run-top_desc_err_rob_full`` and
   ``run-top_latency`` pass (macro cell); ``run-top_throughput`` compares all 4,096 vectors and
   fails on its rate (2.516 cycles per vector, :doc:`../performance`); ``run-top_qr_interval``
   failed on nine tiles kept waiting by their QR engine (41 to 48 cycles) until the engine's
   admission rule changed; it passes now. Not run on this
   design: ``run-top_errors``,
   ``run-top_unaligned``, ``run-top_reset_traffic``, ``run-top_rand_init`` and the debug tests
   other than ``run-top_dbg_counters``. Planted bug: a copy whose lane choice drops the
   fall-back to the lanes with one credit (a vector is sent with no lane strobe when no lane
   holds all its credits) fails ``top_e2e_4x4_qam64`` on the test chip (cycle 1,158 of the
   run; checker: sequence numbers not consecutive).
   On the R-RAM design (this page): the eight ``make run-tb_dist_*`` tests (macro cell and test
   chip, including the abort test with entries left open), ``make run-common_fifo_ram_d5``,
   ``_d6``, ``_d8``, ``_d24``, Verilator -Wall, slang and the Yosys elaboration pass; at the top,
   macro cell, ``top_replay_random``, ``top_unaligned``, ``top_random_jobs``,
   ``top_e2e_4x4_qam64``, ``top_replay_abort``, ``top_replay_store_full``,
   ``top_replay_rd_err`` and ``top_errors`` pass (the simulator of ``dv/mk/dv_top.mk`` for the
   macro configuration, fixed seeds); the test chip was not built. The checker adds, per engine:
   a shadow count of the queued TILE_H tiles (never above six, never below zero, a vector 0
   refused at six, equal to the unit's count), the FIFO region's pointers apart by the queued
   groups of one tile, and no read of the R RAM word written in the same cycle. Planted faults
   (``make mutant-<id>``): ``di01`` (now: R written and a tile counted by every vector of the
   tile) fails ``tb_dist_random``, ``di03`` fails ``tb_dist_kill``; ``di02`` (the lane choice
   without its fall-back) survived ``tb_dist_rate``, which does not see the lane choice; the
   later ``tb_dist_lanes`` checks every vector's lane against the model and kills it.
