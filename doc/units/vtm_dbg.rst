vtm_dbg (Debug and observability)
=================================

RTL folder: not created yet. This page gives the unit's contract.

This unit is not built in this release step (:doc:`../known-issues`); its register windows answer
PSLVERR until it is.

Function
   Performance counters (busy, stall by cause, vectors, discarded paths used, relaxed-rule fills,
   AXI beats and cycles), a trace RAM of time-stamped job and tile events, a capture port that
   freezes one chosen vector's R, z, survivor list and LLRs, and single-step of one job.

Contract
   - Never back-pressures the datapath: trace events pass through a small FIFO and an event that
     finds it full is counted as dropped.
   - Counters frozen and cleared together, with sticky overflow flags feeding IRQ_STATUS.CNT_OVF;
     the trace full condition feeds IRQ_STATUS.TRACE_FULL.

Microarchitecture
-----------------

Not written yet.
