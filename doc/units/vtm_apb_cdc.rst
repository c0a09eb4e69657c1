vtm_apb_cdc (APB clock-domain crossing)
=======================================

RTL folder: ``rtl/cdc``. This page gives the unit's contract.

Function
   The APB4 subordinate of the block and the only crossing between the APB and core clock
   domains.

Interfaces
   - APB4 ports of the top level (APB domain).
   - Register request and response with ``vtm_regs`` (core domain).

Contract
   - Captures one transfer, holds the payload stable, and passes request and response through
     ``vtm_cdc_handshake`` (toggle request and acknowledge through ``vtm_sync_2ff``).
   - PREADY low until the response has returned; PSLVERR and PRDATA from the response.
   - One transfer in flight; no other signal crosses the domains.

Microarchitecture
-----------------

Not written yet.
