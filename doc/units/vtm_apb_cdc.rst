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

File: ``vtm_apb_cdc.sv``.

APB side (pclk_i)
   A three-state machine: IDLE, WAIT, DONE. In IDLE a transfer is launched in the cycle PSEL is
   high and the request crossing is idle (its acknowledge has returned); address, write flag and
   write data are taken from the setup phase (APB holds them until PREADY). WAIT lasts until the
   response crossing delivers; PRDATA and PSLVERR are registered then and driven in DONE, the one
   cycle with PREADY high. PSTRB travels with a write request (0 on a read); PPROT is not used.

Crossings
   Request (write, address, write data, byte strobes: 49 bits) through one ``vtm_cdc_handshake``
   from pclk_i to clk_i; response (read data, slverr: 33 bits) through a second one back. Each holds
   its payload in a source register and crosses only a toggle through ``vtm_sync_2ff``.

Core side (clk_i)
   The request crossing's destination valid is the one-cycle request to ``vtm_regs``; a flop delays
   it by one cycle to launch the response crossing with ``vtm_regs``' registered answer. The
   response crossing is always idle by then (checked by ``vtm_apb_cdc_chk``).

Timing (pclk 100 MHz, clk 500 MHz)
   About 3 core cycles for the request to cross, 1 in ``vtm_regs``, about 3 APB cycles for the
   response: a transfer takes about 6 APB cycles from its setup phase to the cycle with PREADY
   (``tb_regs_map`` at these clocks: an access phase of at most 5 APB cycles).

Resets
   ``presetn_i`` and ``rst_ni`` are the synchronised resets of the two domains (reset
   synchronisers in ``vtm_top``), asserted together.
