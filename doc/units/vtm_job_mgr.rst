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
   - ``vtm_tile_cmd_t`` to each tile buffer (valid/ready); slot-free pulses back (two credits per
     engine).
   - Tile order FIFO (engine index per tile) to the distributor (valid/ready).
   - ``vtm_ctx_mask_t`` kill mask to the distributor, lanes and write DMA (level).
   - ``vtm_retire_t`` and ``vtm_status_ack_t`` from the write DMA (pulses); ``vtm_status_wr_t`` to
     it (valid/ready).
   - Ring registers, control pulses, state and interrupt events with ``vtm_regs``.

Contract
   - Descriptor fetch only into a free context of the ring; beats always accepted.
   - Tile generation by accumulating H_STRIDE, Y_STRIDE and NT * m; no multiply by a variable, no
     divide. Tiles of up to Y_PER_TILE y vectors; G above Y_PER_TILE rejected until the rotation
     replay is built.
   - Per tile: take a slot credit of the engine (round-robin among engines with a free slot), send
     the tile command, issue the H fetch then the y fetch(es), push the engine index into the tile
     order FIFO, in that order of commitment.
   - Weighted round-robin between rings at tile granularity, WEIGHT tiles per turn (0 as 1).
   - A job is complete when no more of its vectors will be dispatched and its retired count equals
     its dispatched count. Completion, status write-back, CONS, DONE_COUNT and interrupt status
     in ring order.
   - Kill mask bit of a context held from the kill until the context has retired every
     dispatched vector.

Microarchitecture
-----------------

Not written yet.
