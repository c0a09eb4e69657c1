vtm_wr_dma (Write DMA)
======================

RTL folder: ``rtl/wrdma``. This page gives the unit's contract.

Function
   Writes the LLR bytes of the released vectors and the status words, and reports write
   completions to the job manager.

Interfaces
   - ``vtm_wr_vec_t`` from the output reorder (valid/ready).
   - ``vtm_status_wr_t`` from the job manager (valid/ready); ``vtm_status_ack_t`` and
     ``vtm_retire_t`` to it (pulses).
   - ``vtm_ctx_mask_t`` kill mask (level).
   - AXI4 AW, W and B channels of the top level; AWCACHE and AWPROT from AXI_ATTR.

Contract
   - Packs consecutive vectors of the same context with contiguous LLR addresses into beats and
     bursts of up to 16 beats, never across 4 KB, WSTRB on partial beats; closes a burst when the
     next vector is of another context, not contiguous, or the burst is full.
   - Up to 8 bursts outstanding, one AWID each; W data after or with its AW; W beats in AW order.
   - Each burst records how many vectors' last byte it carries and reports them in one
     ``vtm_retire_t`` on its B response, with ``err`` for SLVERR or DECERR.
   - Killed vectors are not written and are reported in ``vtm_retire_t`` without a write.
   - A status write is a single 4-byte write in a burst of its own, answered by
     ``vtm_status_ack_t`` on its B response.

Microarchitecture
-----------------

Not written yet.
