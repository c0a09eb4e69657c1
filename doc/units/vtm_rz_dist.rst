vtm_rz_dist (R/z distributor)
=============================

RTL folder: ``rtl/dist``. This page gives the unit's contract.

Function
   Merges the QR engines' outputs (and, when built, the rotation replays') in tile dispatch order,
   gives each vector its global sequence number and reorder slot, and sends R, z and the tag to
   a lane.

Interfaces
   - ``vtm_qr_vec_t`` from each QR engine (valid/ready).
   - Tile order FIFO (engine index per tile) from the job manager (valid/ready).
   - ``vtm_lane_in_t`` to each lane (credit); credit pulses from each lane.
   - Free-slot indication of the output reorder buffer.
   - ``vtm_ctx_mask_t`` kill mask (level).

Contract
   - Takes vectors from the engine named by the head of the tile order FIFO; pops the FIFO after
     the tile's last vector.
   - Sequence number from one 16-bit counter, incremented per vector; reorder slot = low
     log2(REORDER_DEPTH) bits; a vector is sent only when a reorder slot is free.
   - Sends to the lowest-numbered lane that holds a credit; credits initialised to the lanes'
     input FIFO depth.
   - ``tag.killed`` set when the context's kill mask bit is set or the tile carries a read error.
   - Up to one vector per cycle.

Microarchitecture
-----------------

File: ``rtl/dist/vtm_rz_dist.sv``; file list ``rtl/dist/dist.f``. Parameters NUM_QR
(1 .. QR_LIMIT), NUM_LANES (1 .. LANES_LIMIT), LANE_DEPTH (the lanes' input FIFO depth, at least
1) and REORDER_DEPTH (a power of two, 2 .. REORDER_LIMIT), checked at elaboration. Assertions:
``dv/checkers/vtm_rz_dist_chk.sv``, bound by ``vtm_rz_dist_bind.sv``.

Ports
   - ``clk_i``, ``rst_ni`` (in): core clock, asynchronous active-low reset
   - ``jm_dist_order_valid_i`` (in): tile-order FIFO head valid
   - ``jm_dist_order_ready_o`` (out): pop: with the tile's last vector
   - ``jm_dist_order_engine_i`` (in): engine of the next tile [QR_IDX_W]
   - ``qr_dist_valid_i[NUM_QR]`` (in): vector valid per engine
   - ``qr_dist_ready_o[NUM_QR]`` (out): vector ready per engine (only the engine at the FIFO head)
   - ``qr_dist_data_i[NUM_QR]`` (in): ``vtm_qr_vec_t`` per engine (packed array)
   - ``kill_mask_i`` (in): ``vtm_ctx_mask_t`` (level)
   - ``rob_dist_free_i`` (in): pulse: one reorder slot freed
   - ``dist_lane_valid_o[NUM_LANES]`` (out): vector strobe per lane (one-hot or zero, credit-based)
   - ``dist_lane_data_o`` (out): ``vtm_lane_in_t``, shared by all lanes
   - ``lane_dist_credit_i[NUM_LANES]`` (in): pulse per lane: one input FIFO entry freed

Operation
   The head of the tile-order FIFO selects the engine; that engine's vectors are taken in order
   until the one with ``last``, which pops the FIFO entry, so tiles leave in dispatch order. A
   vector is sent when a reorder slot is free (a ``vtm_credit_cnt`` of REORDER_DEPTH, taken per
   vector, returned by ``rob_dist_free_i``) and some lane holds a credit (one ``vtm_credit_cnt``
   of LANE_DEPTH per lane, returned by its credit pulse); it goes to the lowest-index lane with a
   credit (``x & -x`` on the credit flags). The tag is built in the same cycle: ``seq`` from a
   16-bit counter (the reorder slot is its low bits), ``llr_addr`` = the header's ``llr_addr``
   for vector 0 and the previous vector's address + ``llr_bytes`` after it (an accumulator, no
   multiply), ``vec_index`` = ``vec_first + vec``, ``job_last`` = header ``job_last`` and
   ``last``, ``killed`` = kill-mask bit of the context or the tile's read error; ``params``, R and
   z pass through (R travels with every vector, nothing is cached). The lane valid bits and the
   lane data are registered.

Latency and throughput
   One cycle from the engine handshake to the lane strobe; one vector per cycle.

Checked
   As for ``vtm_out_reorder`` (the two units were run together); the checker keeps its own model
   of every lane's credits and of the reorder slots in use.
