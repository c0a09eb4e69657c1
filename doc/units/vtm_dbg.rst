vtm_dbg (Debug and observability)
=================================

RTL folder: none. This unit is **not built**: there is no RTL, no test and no make target for
it. This page gives the contract it is to meet. Until it is built its register windows answer
PSLVERR, IRQ_STATUS.CNT_OVF and TRACE_FULL stay 0 and descriptor flag 2 (capture) is ignored
(:doc:`../known-issues`). Single-step is built in the job manager (below).

Function
   Performance counters (busy, stall by cause, vectors, discarded paths used, relaxed-rule fills,
   AXI beats and cycles), a trace RAM of time-stamped job and tile events, a capture port that
   freezes one chosen vector's R, z, survivor list and LLRs, and single-step of one job.

What exists for it in other units
   - ``vtm_regs`` has the event inputs for the counter-overflow and trace-full interrupts, tied
     low in ``vtm_top``.
   - Single-step: each ring's tile generator (``vtm_tile_gen``) offers one tile per STEP pulse
     while in step mode (ring CTRL.STEP_MODE or descriptor flag 3); ``vtm_regs`` drives both.
   - The capture flag travels in the tile header and the vector tag; the lane's LLR unit drives
     the survivor list (``llr_cap_surv_o``) beside its output, unused in ``vtm_lane``.
   - ``vtm_lane_out_t`` carries the two per-vector counters (``dp_used``, ``relaxed_fills``).

Contract
   - Never back-pressures the datapath: trace events pass through a small FIFO and an event that
     finds it full is counted as dropped.
   - Counters frozen and cleared together, with sticky overflow flags feeding IRQ_STATUS.CNT_OVF;
     the trace full condition feeds IRQ_STATUS.TRACE_FULL.

Microarchitecture
-----------------

Not written (the unit is not built).
