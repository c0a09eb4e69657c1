Architecture
============

Overview
--------

The block turns jobs into LLRs. A job is one descriptor (see :doc:`descriptor`): a number of
received vectors y that share channel matrices H in groups of G adjacent subcarriers, the sizes
NT, NR, constellation and K, and the LLR scale and clip. Software writes descriptors into a
descriptor ring in memory and advances the ring's producer index (the doorbell). The block fetches
the descriptor, validates it, splits the job into tiles, computes R and z = Q^H y per tile in a QR
engine, detects every vector in one of the detection lanes, puts the results back in order, writes
the LLRs, optionally writes a status word back into the descriptor, advances the ring's consumer
index and raises an interrupt.

One module, ``vtm_top``, is parameterised; two wrappers set the shipped configurations
(:doc:`integration`). All units run on the core clock (500 MHz). Only the APB side of
``vtm_apb_cdc`` runs on the APB clock (100 MHz).

Block diagram
-------------

::

   APB4 --> vtm_apb_cdc --> vtm_regs <------------------------ vtm_dbg (counters, trace,
                              |                            capture; observes the units)
                              v
                         vtm_job_mgr ---- fetch commands ----> vtm_rd_dma <== AXI AR / R ==>
                          |   |   |                               |  beats by read ID
                          |   |   | tile commands                 v
                          |   |   +-------------------> vtm_tile_buf[e]  (SLOTS slots per engine)
                          |   |                            |  H and first y vectors   | further y
                          |   |                            v                          v
                          |   |                     vtm_qr_engine[e] --records--> vtm_rot_replay[e]
                          |   |                            |  R, z                    | z
                          |   | tile order FIFO            v                          v
                          |   +-----------------------> vtm_rz_dist  (sequence numbers, reorder
                          |   kill mask                    |          slots, lane credits)
                          |                                v  R + z + tag, credit based
                          |                          vtm_lane[0 .. NUM_LANES-1]
                          |                                |  LLRs + tag
                          |                                v
                          |                          vtm_out_reorder  (release in sequence order)
                          |                                |
                          |                                v
                          +<---- retire, status ack --- vtm_wr_dma <== AXI AW / W / B ==>
                          +----- status write --------->

``e`` runs over the QR engines (NUM_QR). The read DMA and the write DMA share the single AXI4
manager port (read and write channels are independent in AXI4). Each QR engine sends the
direction record of every TILE_H tile, with the tile's header, to its rotation replay; the tile
buffer sends the TILE_Y tiles' y vectors to the replay on a read path of their own. The debug
unit observes the handshakes between the units (gathered in ``vtm_top``) and the job manager's
events, drives no ready and no credit, and answers the register windows at and above 0x400
through ``vtm_regs`` (:doc:`registers`).

Units and their contracts
-------------------------

Each unit has a page of its own under "Units" with its contract; this section gives the summary.

vtm_job_mgr
   NUM_RINGS descriptor rings with doorbells; weighted round-robin between rings at tile
   granularity; descriptor prefetch into a one-descriptor buffer per ring and validation; two job
   contexts per ring (context number ``ctx = ring * 2 + slot``); one tile generator per ring
   (tile generation by accumulating strides); dispatch of tiles to QR engines, each tile into
   the lowest free one of the engine's SLOTS tile-buffer slots (a free bit per slot, set again
   by the tile buffer's free report) and, for a group of more than one tile, a record entry of
   the engine; drain, abort and error handling per ring; completion in ring
   order with one status write-back per ring at a time; interrupt events; a token bucket per
   ring for bandwidth regulation.
vtm_rd_dma
   Turns fetch commands into AXI4 read bursts: splits at 16 beats and at 4 KB boundaries, reads
   from the aligned-down address for starts and ends not aligned to the bus width and marks the
   unused lanes invalid, keeps up to 16 bursts in flight with one read ID each, and steers every
   returning beat to its destination by a per-ID table. Reports RRESP errors to the owning job.
vtm_tile_buf
   Per QR engine, SLOTS tile slots in 1R1W row RAMs with a bit write mask: the even rows of all
   slots in one RAM and the odd rows in another, one copy of each per read path (a beat writes
   its lanes into at most two rows; :doc:`units/vtm_tile_buf`). Accepts beats in any order;
   presents a TILE_H tile one complex sample per cycle to the QR engine in the input schedule
   of the thesis, Appendix C, Table C.1, and a TILE_Y tile one y vector per transfer to the
   rotation replay, on separate read paths.
vtm_qr_engine
   QR decomposition by CORDIC Givens rotations (the thesis, sections 5.4 to 5.6) of one H with up
   to four y vectors every 40 cycles; R scaled by the constellation normalisation constant.
   Algorithm: ``spec/qr``.
vtm_rot_replay
   Stores the direction record of each group's H (REC_DEPTH entries per engine, at the group's
   record entry) and applies the same rotations to the group's further y vectors, the TILE_Y
   tiles, bit-exact with the QR engine's own y path, one vector every 4 cycles
   (:doc:`units/vtm_rot_replay`).
vtm_rz_dist
   Takes QR engine and rotation replay outputs in tile order (engine and kind from the tile
   order FIFO), keeps each group's R for its TILE_Y vectors (one RAM per engine: the group's
   record entry, or a FIFO region for single-tile groups), allocates the global sequence
   number and the output reorder slot of each vector, reads the kill mask, and sends R, z and
   the tag to a lane with a credit, chosen round robin among the lanes that hold all their
   credits, else among those that hold one.
vtm_lane
   One soft-output K-Best detection lane: level pipeline, discarded-path unit, last-level and LLR
   unit. Algorithm: ``spec/detect``.
vtm_out_reorder
   A buffer indexed by the low bits of the sequence number. Lanes write in any order; it releases
   vectors to the write DMA strictly in sequence order.
vtm_wr_dma
   Packs consecutive LLR vectors of one context with contiguous addresses into bursts of up to 16
   beats that do not cross 4 KB, with WSTRB for partial beats, up to 8 bursts outstanding; counts
   B responses into retire reports; performs status write-backs.
vtm_regs
   The register file in the core domain (:doc:`registers`).
vtm_apb_cdc
   The only clock-domain crossing of the block: APB4 subordinate in the APB domain, register
   request and response carried by toggle handshakes.
vtm_dbg
   Performance counters (window 0x400), the trace RAM of time-stamped job and tile events
   (window 0x800, TRACE_DEPTH entries) and the capture of one chosen vector (window 0xC00),
   from observed handshakes only; counter overflow and trace full are interrupt events to
   ``vtm_regs``. Single-step is in the job manager's tile generators and the ring CTRL
   register.

Data flow of one job
--------------------

1. Software writes the descriptor at ring base + 64 * PROD, then writes PROD + 1 (wrapping at
   SIZE) to the ring's PROD register.
2. The job manager sees PROD different from its fetch pointer and, when the ring's descriptor
   buffer is empty, issues a 64-byte descriptor fetch into it (prefetch while earlier jobs run).
3. The descriptor is validated (:doc:`descriptor`) and starts as a job when a job context and the
   ring's tile generator are free. A failing descriptor is not started; the ring's earlier jobs
   complete and the ring then halts.
4. For each group g of G vectors, the job manager emits one ``TILE_H`` tile: H of the group and
   its first min(G_rem, 4) y vectors, where G_rem is the number of vectors of the group not yet
   covered, then ``TILE_Y`` tiles of up to 4 y vectors for the rest of the group, all on the same
   engine; a group of more than one tile holds a record entry of that engine from its TILE_H
   tile to its last vector.
5. For each tile the job manager takes a free slot of the chosen engine, sends the tile command
   to that engine's tile buffer, issues the H fetch (TILE_H) and the y fetches, and pushes engine
   and kind into the tile order FIFO.
6. The QR engine produces one ``vtm_qr_vec_t`` per y vector of a TILE_H tile and the direction
   record of its H; the rotation replay applies that record to the y vectors of the group's
   TILE_Y tiles and produces one ``vtm_rep_vec_t`` per vector. The distributor takes the tiles
   in dispatch order, assigns sequence number and reorder slot and sends each vector, with its
   group's R, to a lane.
7. The lane writes its result into the reorder buffer at the vector's slot; the reorder buffer
   releases it in sequence order to the write DMA, which writes the LLR bytes.
8. On each B response the write DMA reports the number of vectors retired for the context. When
   every dispatched vector of the job has retired, the job is complete; in ring order the job
   manager writes the status word (if requested), advances CONS and DONE_COUNT, and sets the
   interrupt status.

Ordering and deadlock rules
---------------------------

These rules hold for every unit and every configuration. They are the conditions under which the
block makes progress from every reachable state.

Global sequence numbers
   The distributor gives every vector a 16-bit sequence number from one global counter, in tile
   dispatch order and, within a tile, in vector order. The counter wraps. The output reorder
   buffer releases vectors strictly in sequence order. REORDER_DEPTH is a power of two and at most
   128, so the slot of a vector is the low log2(REORDER_DEPTH) bits of its sequence number and no
   two vectors in flight share a slot.
Reorder slot reserved before dispatch
   The distributor sends a vector to a lane only when the reorder buffer has a free slot for it
   (a count of free slots, decremented at dispatch, incremented when the reorder buffer releases a
   vector). A lane therefore never waits for space in the reorder buffer, only for its one write
   port (at most NUM_LANES - 1 cycles per result), and the oldest vector in flight can always
   complete.
Credits
   Lanes accept vectors by credit (one credit per free entry of the lane's input FIFO, returned
   one per pop); the distributor sends only with a credit. The job manager keeps a free bit per
   tile-buffer slot of each QR engine and issues a tile's fetches only after it has taken a free
   slot, so every returning read beat has a destination and the read data channel is never
   blocked by a full tile buffer. A ring issues a descriptor fetch only when its descriptor
   buffer is empty, so descriptor beats always have a destination.
Every dispatched vector retires exactly once
   Every vector the job manager dispatches (every y vector of every tile sent to a tile buffer)
   reaches the write DMA and is counted once in a ``vtm_retire_t`` report, whether it was written,
   killed, or carried a read error. A read that fails still completes its burst (AXI4 returns all
   beats), so a tile slot always fills to its element count and the tile always passes through the
   QR engine. A job is complete when its dispatched-vector count equals its retired-vector count
   and no more vectors will be dispatched.
Kill by tag
   Aborts and errors never remove an item from the middle of a pipeline. The job manager holds a
   kill mask with one bit per context, set from the kill until the context is retired. The
   distributor sets ``tag.killed`` for vectors of a killed context (or of a tile with a read
   error); lanes and the write DMA read the mask as well. Killed vectors still flow through every
   unit and retire without an LLR write. Vectors of other contexts and other rings are not
   disturbed.
Ring order
   Jobs of one ring complete and are reported in ring order, although two jobs of a ring may be in
   flight at the same time. A job's status word is written after every LLR write of the job has
   received its B response; when software sees the status word change or CONS move past the job,
   all of the job's LLR writes have been answered.
No interface drops data
   Every interface is valid/ready, credit based, or a single-cycle pulse that the receiver always
   accepts (:doc:`interfaces`). The debug unit's counters, trace and capture only observe: they
   never back-pressure the datapath.
Independence of rings
   Drain, abort, errors and single-step of one ring affect only that ring's contexts. Other rings
   keep their round-robin turns and their vectors in flight.
Bandwidth regulation
   Each ring can be held to a share of the AXI bus by a token bucket in the job manager (ring
   registers BW_RATE and BW_BURST, :doc:`registers`). A descriptor read, and a tile with its H
   and y fetches, its LLR bytes and its job's status write, are charged in beats when they are
   dispatched, so the regulation needs no feedback from the AXI side. A ring whose bucket is
   below the cost of its next tile (for a descriptor read: its cost plus the configuration's
   largest tile cost, since a tile may be charged in the same cycle) takes no turn in the
   round-robin; nothing in flight is held and no other ring waits for it. Regulation is off at
   reset, and off it changes no cycle.
Clock gating
   The QR engines with their replays and the lanes run on coarsely gated clocks, on while the
   unit holds or is offered work and for a hang-over after it (:doc:`integration`, "Clock
   gating"). The gates never change a result or a cycle count.
