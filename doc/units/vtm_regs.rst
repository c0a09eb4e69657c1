vtm_regs (Register file)
========================

RTL folder: ``rtl/regs``. This page gives the unit's contract.

Function
   The register map of :doc:`../registers` in the core clock domain.

Interfaces
   - Register request (address, write, write data) from ``vtm_apb_cdc`` and response (read data,
     error) to it, one cycle after the request.
   - Ring configuration, control pulses and state with the job manager; interrupt events from the
     job manager and the debug unit.
   - The debug unit's answer (read data, error) to the same request, one cycle after it: selected
     for offsets at and above 0x400 (counter, trace and capture windows).
   - ``irq_done_o``, ``irq_error_o``, ``irq_cnt_ovf_o``, ``irq_trace_full_o``: registered.
   - AXI_ATTR and CTRL values to the DMA units and the job manager; CTRL.CG_DIS
     (``regs_cg_dis_o``, a flop) to the clock gates of ``vtm_top``.
   - Per ring, the bandwidth regulation fields (BW_RATE.EN, BW_RATE.RATE, BW_BURST) in the ring
     configuration to the job manager, and the token level (BW_LEVEL) from it in the ring
     state.

Contract
   - Every offset, field, reset value and access type of :doc:`../registers` below 0x400,
     including PSLVERR for unmapped offsets, read-only writes and refused writes; the debug
     windows are ``vtm_dbg``'s.
   - PSTRB per byte: an unstrobed byte keeps an RW field and writes 0 into W1C and W1P fields.
   - W1C with set priority when an event and a clear fall on the same cycle.

Microarchitecture
-----------------

Files: ``vtm_regs.sv``, ``vtm_regs_pkg.sv`` (register request and response, ring
configuration, ring control pulses, ring state, ring events).

Parameters
   NUM_QR, NUM_LANES, K_MAX, MOD_MAX, NUM_RINGS, AXI_DW, TRACE_DEPTH, REORDER_DEPTH: they give the
   CONFIG and CONFIG2 values and are checked at elaboration.

Request decode
   One request per cycle (a valid pulse with write, address, write data). The global offsets are
   decoded by an exact compare of the 12-bit address; ring registers by subtracting 0x100, taking
   bits 11:6 as the ring index (hit when below NUM_RINGS) and bits 5:0 as the register. Every
   other address below 0x400, including unaligned ones, answers slverr with data 0. The response
   (read data, slverr) is a register loaded in the request cycle and read by ``vtm_apb_cdc`` in
   the next cycle; a flop loaded in the request cycle (address at or above 0x400) selects the
   debug unit's registered answer instead, through one 2-to-1 multiplexer.

Writes
   Take effect at the end of the request cycle. The write data of an RW register is merged with
   its current value by the byte strobes (the register's read value for the unstrobed bytes);
   W1C and W1P fields take the write data ANDed with the strobe mask. The refused-write checks
   use the merged value. The ring CTRL pulses ``enable_set`` and ``enable_clr`` come only from
   a write with PSTRB[0] set (ENABLE is in byte 0). Refused writes (slverr, no effect): BASE_LO,
   BASE_HI and SIZE while the ring's state is RUNNING, DRAINING or ABORTING; SIZE below 2; PROD
   not below SIZE; CTRL with ENABLE = 1 while SIZE is below 2; BW_RATE with RATE above
   0x1_0000 (one beat per cycle); BW_BURST below BW_BURST_MIN (64); any write of a read-only
   register (BW_LEVEL among them). BW_RATE and BW_BURST are written in every ring state; their
   values reach the job manager's token bucket one cycle after the request (the configuration
   register) and the bucket registers EN and RATE once more. BW_BURST resets to 64 and BW_LEVEL
   reads the job manager's level (0x0040_0000 after reset).
   An accepted SIZE write clears PROD and sends the ``idx_clr`` pulse that clears CONS and the
   fetch pointer in the job manager. A CTRL write stores ENABLE, STEP_MODE and WEIGHT and sends
   the ring control pulses registered, one cycle after the request, together with the updated
   configuration: ``drain_req``, ``abort_req`` and ``step_req`` for DRAIN, ABORT and STEP;
   ``enable_clr`` for ENABLE = 0; ``enable_set``, the start command, for ENABLE = 1 with DRAIN,
   ABORT and STEP 0, so never together with ``drain_req``, ``abort_req`` or ``step_req``.

Interrupts
   IRQ_STATUS, RING_DONE and RING_ERR are set by the job manager's per-ring event pulses (and the
   debug unit's pulses for bits 2 and 3) and cleared by writing 1; an event in the clearing cycle
   wins. Each interrupt output is a flop of (IRQ_STATUS and IRQ_ENABLE).
