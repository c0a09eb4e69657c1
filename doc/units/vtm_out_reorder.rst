vtm_out_reorder (Output reorder)
================================

RTL folder: ``rtl/reorder``. This page gives the unit's contract.

Function
   A buffer of REORDER_DEPTH entries indexed by the low bits of the sequence number. Lanes write
   results in any order; the buffer releases them to the write DMA strictly in sequence order.

Interfaces
   - ``vtm_lane_out_t`` from each lane (valid/ready).
   - ``vtm_wr_vec_t`` to the write DMA (valid/ready).
   - Free-slot indication to the distributor (one per released vector).

Contract
   - Each lane hands its result to an entry register of its own; a lane is accepted whenever its
     entry is empty or is granted in that cycle (its slot was reserved at dispatch, so an entry
     never waits for space), and a lane's ready depends only on flops, never on another lane's
     valid in the same cycle. An entry waits at most NUM_LANES - 1 cycles for its grant.
   - Releases the entry of the next sequence number as soon as it is present; killed vectors pass
     through like the others.
   - The slots are one ``vtm_ram_1r1w`` (one write port, one read port).

Microarchitecture
-----------------

File: ``rtl/reorder/vtm_out_reorder.sv``; file list ``rtl/reorder/reorder.f``. Parameters
NUM_LANES (1 .. LANES_LIMIT) and DEPTH (the configuration's REORDER_DEPTH: a power of two,
2 .. REORDER_LIMIT), checked at elaboration. Assertions: ``dv/checkers/vtm_out_reorder_chk.sv``,
bound by ``vtm_out_reorder_bind.sv``.

Ports
   - ``clk_i``, ``rst_ni`` (in): core clock, asynchronous active-low reset
   - ``lane_rob_valid_i[NUM_LANES]`` (in): result valid per lane
   - ``lane_rob_ready_o[NUM_LANES]`` (out): result ready per lane (its entry empty or granted)
   - ``lane_rob_data_i[NUM_LANES]`` (in): ``vtm_lane_out_t`` per lane (packed array)
   - ``rob_wr_valid_o`` (out): vector valid (from a flop)
   - ``rob_wr_ready_i`` (in): vector ready
   - ``rob_wr_vec_o`` (out): ``vtm_wr_vec_t``, strictly in sequence order
   - ``rob_dist_free_o`` (out): pulse: one slot freed (one per released vector)

Write side
   Each lane has one entry register (tag and LLRs; the path statistics are not stored, the debug
   unit reads them at the lane port) that takes the lane's result when it is empty or granted in
   the same cycle, so ``lane_rob_ready_o[l]`` is ``~entry_valid[l] | grant[l]``: a function of
   flops only. Before, ready was the arbiter's grant over the lanes' valid bits, so a lane's
   ready depended on the other lanes' valids in the same cycle (the block's worst top-level path
   before placement ran from one lane's ``lane_rob_valid_o`` through the arbitration to another
   lane's ``lane_rob_ready_i``). A ``vtm_rr_arb`` over the full entries drives the single RAM
   write port; an entry waits at most NUM_LANES - 1 cycles for its grant, and a lane whose entry
   is granted can hand over its next result in the same cycle (one per cycle per lane without
   contention). One write port suffices because the distributor sends at
   most one vector per cycle, so the lanes together deliver at most one per cycle on average;
   a write port per lane would multiply the RAM ports for no throughput gain. The granted result
   entry is registered, then written into
   ``vtm_ram_1r1w`` (DEPTH entries of ``vtm_wr_vec_t``) at slot ``tag.seq[log2 DEPTH - 1:0]``, and
   the slot's valid flop is set at the same clock edge. The distributor reserved the slot before
   it sent the vector, so the slot is always free: the lanes never wait for space.

Read side
   A head pointer (the low bits of the next sequence number) reads its slot as soon as the valid
   bit is set and a credit is free (entries of the three-entry output ``vtm_fifo`` plus the read
   in flight below three: one read per cycle across the RAM's one-cycle latency). The read clears
   the valid bit, advances the head and sends one ``rob_dist_free_o`` pulse (registered). The
   valid bit is set with the RAM write, so a read comes at least one cycle after the write and
   returns the new data. Killed vectors pass like the others.

Latency and throughput
   A vector that is next in order and finds no other entry full leaves 5 cycles after its lane
   handshake (entry, write register, RAM write with the valid bit, RAM read, output FIFO); one
   vector in and one out per cycle.

Checked
   Verilator -Wall and slang lint and Yosys elaboration at both configurations. Unit tests
   ``tb_reorder_*`` (:doc:`../testplan`), which check at the lane port that a lane's first
   result and any result offered more than NUM_LANES cycles after its previous one are accepted
   at once and that no lane waits more than NUM_LANES - 1 cycles; the bound checker asserts the
   grant rules over the entries and the entries' wait bound. The formal proof (``make
   formal-reorder``) covers the entries: in-order retire with data, an empty entry accepts, the
   grant rules, with an invariant per entry. An entry register loaded whenever its lane is valid
   (instead of when empty or granted), planted in a copy, failed ``tb_reorder_random`` (the
   checker's ``a_slot_free``). Earlier, before those tests, a throwaway
   harness (not in the project) connected ``vtm_rz_dist`` and this unit through lane models
   (input FIFO of LANE_DEPTH with credit pulses, 0 to 40 cycles per vector) with both checkers
   bound and ran 3,000 random tiles (7,559 vectors, random engine per tile, read errors, a killed
   context, random output back-pressure): every vector left in sequence order with the tag and
   payload expected from its tile, no assertion, at 4 lanes x 2 entries, 1 lane x 2 entries with
   DEPTH 16, and DEPTH 4 with 1-entry lanes. With zero-latency lanes and no back-pressure the
   pair moved 1.0 vector per cycle.
