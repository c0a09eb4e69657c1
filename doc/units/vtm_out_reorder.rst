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

Not written yet.
