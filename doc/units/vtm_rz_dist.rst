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

Not written yet.
