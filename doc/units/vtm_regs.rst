vtm_regs (Register file)
========================

RTL folder: ``rtl/regs``. This page gives the unit's contract.

Function
   The register map of :doc:`../registers` in the core clock domain.

Interfaces
   - Register request (address, write, write data) from ``vtm_apb_cdc`` and response (read data,
     error) to it, one cycle after the request.
   - Ring configuration, control pulses and state with the job manager; interrupt events from the
     job manager and, when built, the debug unit.
   - ``irq_done_o``, ``irq_error_o``, ``irq_cnt_ovf_o``, ``irq_trace_full_o``: registered.
   - AXI_ATTR and CTRL values to the DMA units and the job manager.

Contract
   - Every offset, field, reset value and access type of :doc:`../registers`, including PSLVERR
     for unmapped offsets, read-only writes, refused writes and the windows of features not built.
   - W1C with set priority when an event and a clear fall on the same cycle.

Microarchitecture
-----------------

Not written yet.
