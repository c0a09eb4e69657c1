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
   - Accepts a lane result in every cycle in which it is offered (its slot was reserved at
     dispatch), so lanes never wait on it; with several lanes offering in one cycle it accepts at
     least one and the others wait.
   - Releases the entry of the next sequence number as soon as it is present; killed vectors pass
     through like the others.
   - RAM through ``vtm_ram_1p`` (with a read/write arbiter) or ``vtm_ram_1r1w``.

Microarchitecture
-----------------

File: ``rtl/reorder/vtm_out_reorder.sv``; file list ``rtl/reorder/reorder.f``. Parameters
NUM_LANES (1 .. LANES_LIMIT) and DEPTH (the configuration's REORDER_DEPTH: a power of two,
2 .. REORDER_LIMIT), checked at elaboration. Assertions: ``dv/checkers/vtm_out_reorder_chk.sv``,
bound by ``vtm_out_reorder_bind.sv``.

Ports
   - ``clk_i``, ``rst_ni`` (in): core clock, asynchronous active-low reset
   - ``lane_rob_valid_i[NUM_LANES]`` (in): result valid per lane
   - ``lane_rob_ready_o[NUM_LANES]`` (out): result ready per lane (the arbiter's grant)
   - ``lane_rob_data_i[NUM_LANES]`` (in): ``vtm_lane_out_t`` per lane (packed array)
   - ``rob_wr_valid_o`` (out): vector valid (from a flop)
   - ``rob_wr_ready_i`` (in): vector ready
   - ``rob_wr_vec_o`` (out): ``vtm_wr_vec_t``, strictly in sequence order
   - ``rob_dist_free_o`` (out): pulse: one slot freed (one per released vector)

Write side
   A ``vtm_rr_arb`` over the lanes' valid bits drives the single RAM write port; ready is the
   grant, so a lane offering a result is accepted in the same cycle unless another lane is, and
   waits at most NUM_LANES - 1 cycles. One write port suffices because the distributor sends at
   most one vector per cycle, so the lanes together deliver at most one per cycle on average;
   a write port per lane would multiply the RAM ports for no throughput gain. The granted result
   (tag and LLRs; the path statistics are not stored) is registered, then written into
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
   A vector that is next in order leaves 4 cycles after its lane handshake (write register, RAM
   write with the valid bit, RAM read, output FIFO); one vector in and one out per cycle.

Checked
   Verilator -Wall and slang lint and Yosys elaboration at both configurations. Unit tests
   ``tb_reorder_*`` (:doc:`../testplan`). Earlier, before those tests, a throwaway
   harness (not in the project) connected ``vtm_rz_dist`` and this unit through lane models
   (input FIFO of LANE_DEPTH with credit pulses, 0 to 40 cycles per vector) with both checkers
   bound and ran 3,000 random tiles (7,559 vectors, random engine per tile, read errors, a killed
   context, random output back-pressure): every vector left in sequence order with the tag and
   payload expected from its tile, no assertion, at 4 lanes x 2 entries, 1 lane x 2 entries with
   DEPTH 16, and DEPTH 4 with 1-entry lanes. With zero-latency lanes and no back-pressure the
   pair moved 1.0 vector per cycle.
