Integration
===========

Configurations
--------------

``vtm_top`` is parameterised; two wrappers fix the shipped configurations and have the same ports
as ``vtm_top``.

==============  ======================================  ==================  ==================
Parameter       Meaning                                 vtm_top_macro       vtm_top_testchip
==============  ======================================  ==================  ==================
NUM_QR          QR engines                              2                   1
NUM_LANES       detection lanes                         4                   1
K_MAX           largest K                               16                  4
MOD_MAX         largest constellation (vtm_mod_e)       MOD_QAM256          MOD_QAM64
NUM_RINGS       descriptor rings                        8                   2
AXI_DW          AXI data width, bits                    128                 64
TRACE_DEPTH     trace entries                           2048                64
REORDER_DEPTH   output reorder entries                  128                 16
LANE_DEPTH      input FIFO entries per lane             2                   2
SLOTS           tile slots per engine                   12                  14
REC_DEPTH       record entries per engine               8                   8
==============  ======================================  ==================  ==================

NT_MAX and NR_MAX are 4 in both. Legal parameter values: NUM_QR 1 or 2, NUM_LANES 1 to 4,
K_MAX 2 to 16, MOD_MAX MOD_QAM64 or MOD_QAM256, NUM_RINGS 1 to 8, AXI_DW 64 or 128,
REORDER_DEPTH a power of two from 2 to 128, TRACE_DEPTH a power of two of at least 2 (the trace
RAM's entries), LANE_DEPTH at least 1, SLOTS 2 to 16 (TB_SLOTS_MAX),
REC_DEPTH a power of two from 2 to 8 (REC_DEPTH_MAX); their sizing is in :doc:`performance`
("Replay path: design figures"). Elaboration stops with an
error for any other value: ``vtm_top`` checks NUM_QR, NUM_LANES, NUM_RINGS, AXI_DW, K_MAX, SLOTS
and REC_DEPTH,
and the units check the rest (``vtm_lane`` K_MAX and its FIFO depth, ``vtm_qr_engine`` MOD_MAX,
``vtm_rz_dist`` and ``vtm_out_reorder`` REORDER_DEPTH, ``vtm_regs`` TRACE_DEPTH). The CONFIG and
CONFIG2 registers report the values (:doc:`registers`).

Clocks
------

==========  ==========  ==============================================================
Clock       Frequency   Used by
==========  ==========  ==============================================================
clk_i       500 MHz     every unit; the AXI4 port, the interrupts and ``test_mode_i``
                        are in this domain
pclk_i      100 MHz     the APB4 port and the APB side of ``vtm_apb_cdc`` only
==========  ==========  ==============================================================

The two clocks are asynchronous to each other; no frequency ratio is assumed. The design is
timed for 2 ns (core) and 10 ns (APB) on asap7.

Resets
------

- ``rst_ni`` resets the core domain, ``presetn_i`` the APB domain. Both are asynchronous and
  active low.
- Each goes through its own reset synchroniser ``vtm_rst_sync`` in its own domain: assertion is
  asynchronous, de-assertion is synchronised to the domain's clock by two flops. The clock must
  run while reset is released.
- Control state is reset; datapath registers have no reset and are written before they are used.
- Assert and release both resets together (from one reset source). Resetting only one domain
  while the other is in operation is not supported: an APB transfer in progress is then lost or
  carried out a second time (an APB-domain reset returns the request toggle of the crossing to
  its reset value, which the core domain can take as a new request with the last payload).
- After both resets are released and synchronised, every register has its reset value, every
  ring is IDLE and the block issues no AXI transaction until a ring is enabled.

Clock domain crossing
---------------------

``vtm_apb_cdc`` is the only block that crosses between the domains; no other signal crosses but
the static ``test_mode_i`` (below). It
captures one APB transfer (address, write flag, write data) in the APB domain, holds it stable and
passes a toggle request to the core domain through a two-flop synchroniser (``vtm_cdc_handshake``).
The core-domain register file answers in one cycle; the response (read data, PSLVERR) returns by the
same mechanism. PREADY is low until the response has arrived, so every access has wait states: about
3 core cycles for the request, 1 in the register file and about 3 APB cycles for the response, about
6 APB cycles from the setup phase to PREADY at 100 MHz and 500 MHz (:doc:`units/vtm_apb_cdc`). One
transfer is in flight at a time.

Constraints for the crossing (``syn/vtm.sdc``; :doc:`synthesis`, "Constraints"). An integrator's
SDC needs the same:

- A bound on the crossing paths, three in each handshake: the request toggle into its first
  synchroniser flop, the held payload register into its capture register, and the acknowledge
  toggle into its first synchroniser flop. Each gets one core clock period (2.000 ns) of data-path
  delay, clock latencies ignored (``set_max_delay -datapath_only`` where the timing tool has it;
  ``syn/vtm.sdc`` uses OpenSTA's ``-ignore_clock_latency``), and no hold check. This relies on the
  payload being held stable while the toggles pass their two-flop synchronisers.
- One false path: from ``test_mode_i`` to the asynchronous set and clear pins of the APB-clock
  flops, which it reaches through the APB reset synchroniser's test-mode bypass. It is a
  core-clock input that does not change in operation ("Test mode" below), so its edge has no
  timing relation to the APB clock.
- Nothing else between the domains: no asynchronous clock groups and no other false path between
  the two clocks (in OpenSTA either takes precedence over the bound, and it hides any other path).
  Every other path between the domains is then timed at the clocks' edge relationship and
  reported; the block has none, so a path that static timing reports there, outside the bounded
  ones, is an unsynchronised crossing to be fixed, not waived.

Interrupts
----------

``irq_done_o``, ``irq_error_o``, ``irq_cnt_ovf_o``, ``irq_trace_full_o`` are level interrupts,
active high, each the output of a flop in the core domain (IRQ_STATUS and IRQ_ENABLE of
:doc:`registers`), so they are glitch-free. They stay high until software clears the status bit
or the enable bit. An interrupt controller in another clock domain synchronises them.
``irq_cnt_ovf_o`` follows a performance counter overflow and ``irq_trace_full_o`` a full trace
RAM (the debug unit's events, :doc:`registers`).

Test mode
---------

``test_mode_i`` is held at 1 in scan test and at 0 in operation. When 1, both reset
synchronisers are bypassed, so the reset pins drive the flops' resets directly, and every
coarse clock gate (below) passes the clock: its test enable is ``test_mode_i``, so scan shift
and capture reach every flop whatever the gates' functional enables hold.

Clock gating
------------

Each QR engine with its rotation replay, and each detection lane, runs on a gated copy of
``clk_i`` (``vtm_cg_ctrl`` in ``vtm_top``, through the clock-gate wrapper ``vtm_clk_gate``,
the block's only clock gate). Every other unit runs on ``clk_i``. Gating changes power only:
no result and no cycle count of a busy unit changes, and a gated unit's outputs hold the values
of its idle state.

- Enable of an engine's gate: a tile command offered to or held by its tile buffer, a tile or
  y vector in the engine or its replay (from the tile command taken to the tile's last vector
  taken by the distributor, from the engine for TILE_H tiles, from the replay for TILE_Y
  tiles), any valid of the engine's or replay's handshakes; then a hang-over of 8 cycles. The
  tile command comes well before the tile buffer can offer the tile's first element (the
  element needs the tile's read data, which the H fetch after the command brings), so the
  clock runs before the engine is offered anything.
- Enable of a lane's gate: a vector sent by the distributor, which wakes the clock in that same
  cycle (the send is a flop of the distributor and the lane has no ready: the vector is taken at
  the edge that closes the cycle), a vector held (sent, its LLRs not yet taken by the output
  reorder), the lane's output valid; then the hang-over. The lane reads the kill mask only at
  the output of a vector it holds, and it returns a credit only for a vector it pops, so no
  level or pulse that reaches a gated lane can be missed.
- The hang-over covers the units' internal settling after their last handshake (credit
  returns between stages, the QR engine's admission timers, which expire within 40 cycles of a
  tile's first element, long before its last vector leaves) and avoids toggling the gate in
  short gaps.
- The enable is an OR of flops: the hang-over count, CTRL.CG_DIS (register bit, a flop of
  ``vtm_regs``) and, for a lane, the distributor's send flop. It is timed as a clock-gating
  check against the clock's rising edge (``syn/vtm.sdc``); the behavioural wrapper samples it
  at the falling edge, a stricter condition.
- CTRL.CG_DIS = 1 (:doc:`registers`) keeps every gated clock running; ``test_mode_i`` = 1 does
  too. The clocks run through reset and for 8 cycles after it.
- The debug unit counts the gated cycles of each engine (counter GATED, engine offset 10) and
  each lane (lane offset 7).
- Layout flow: ``vtm_clk_gate`` is replaced by its flow view (``syn/cg/vtm_clk_gate.sv``), the
  platform's integrated clock gate cell (latch and AND), whose enable static timing checks as a
  clock-gating check. The gated clocks are ``clk_i`` propagated through the cell, no generated
  clock of their own; clock tree synthesis balances them with the ungated tree.
- The bound checker ``vtm_top_cg_chk`` (``dv/checkers``) asserts in every top-level test that a
  gated unit is neither offered nor holding work in a cycle whose edge its gate suppresses.
- Tests: ``make run-tb_cg_ctrl`` checks the controller alone against the rule above (clock on
  in test mode, with CG_DIS, with a wake, or within the hang-over of work), cycle by cycle, on
  the gate's output clock; it passes, and a copy whose enable leaves out the wake fails it.
  ``make run-top_cg_compare`` runs one random job mix with gating on and with CG_DIS = 1 and
  requires the same AXI traffic, cycle for cycle, and the same bytes written; the top-level
  tests of the bandwidth regulation and of clock gating are listed in ``dv/mk/dv_top_bw.mk``.

AXI4 manager
------------

- 40-bit addresses; data width AXI_DW; full-width beats only (AxSIZE = log2(AXI_DW/8)); INCR
  bursts of 1 to 16 beats; no burst crosses a 4 KB boundary; WSTRB marks partial beats.
- Up to 16 read bursts in flight with distinct ARIDs (AXI_RID_W = 4) and up to 8 write bursts
  with distinct AWIDs (AXI_WID_W = 3). Read data of different IDs may return interleaved.
- ARCACHE, ARPROT, AWCACHE and AWPROT come from the AXI_ATTR register (reset: cache 0b0011,
  protection 0).
- The port has no AxLOCK, AxQOS, AxREGION or user signals; the interconnect ties them to 0
  (normal access, no QoS).
- SLVERR and DECERR on R or B are reported per job (:doc:`descriptor`).

Top-level ports
---------------

Direction is seen from the block. Widths use the package constants APB_AW = 12,
AXI_RID_W = 4, AXI_WID_W = 3 and the parameter AXI_DW.

=====================  =========  ===============  ===============================================
Port                   Direction  Width            Function
=====================  =========  ===============  ===============================================
clk_i                  in         1                core clock, 500 MHz
rst_ni                 in         1                core reset, asynchronous, active low
pclk_i                 in         1                APB clock, 100 MHz
presetn_i              in         1                APB reset, asynchronous, active low
test_mode_i            in         1                DFT: clock gates on, reset synchronisers
                                                   bypassed
psel_i                 in         1                APB select
penable_i              in         1                APB enable
pwrite_i               in         1                APB write
paddr_i                in         APB_AW           APB byte address
pwdata_i               in         32               APB write data
pstrb_i                in         4                APB write strobes (byte lanes, register map)
pprot_i                in         3                APB protection (ignored)
prdata_o               out        32               APB read data
pready_o               out        1                APB ready
pslverr_o              out        1                APB error
m_axi_awid_o           out        AXI_WID_W        write address ID
m_axi_awaddr_o         out        40               write address
m_axi_awlen_o          out        8                burst length - 1 (0 .. 15)
m_axi_awsize_o         out        3                log2(AXI_DW/8)
m_axi_awburst_o        out        2                INCR
m_axi_awcache_o        out        4                from AXI_ATTR
m_axi_awprot_o         out        3                from AXI_ATTR
m_axi_awvalid_o        out        1                write address valid
m_axi_awready_i        in         1                write address ready
m_axi_wdata_o          out        AXI_DW           write data
m_axi_wstrb_o          out        AXI_DW/8         write strobes
m_axi_wlast_o          out        1                last beat of the burst
m_axi_wvalid_o         out        1                write data valid
m_axi_wready_i         in         1                write data ready
m_axi_bid_i            in         AXI_WID_W        write response ID
m_axi_bresp_i          in         2                write response
m_axi_bvalid_i         in         1                write response valid
m_axi_bready_o         out        1                write response ready
m_axi_arid_o           out        AXI_RID_W        read address ID
m_axi_araddr_o         out        40               read address
m_axi_arlen_o          out        8                burst length - 1 (0 .. 15)
m_axi_arsize_o         out        3                log2(AXI_DW/8)
m_axi_arburst_o        out        2                INCR
m_axi_arcache_o        out        4                from AXI_ATTR
m_axi_arprot_o         out        3                from AXI_ATTR
m_axi_arvalid_o        out        1                read address valid
m_axi_arready_i        in         1                read address ready
m_axi_rid_i            in         AXI_RID_W        read data ID
m_axi_rdata_i          in         AXI_DW           read data
m_axi_rresp_i          in         2                read response
m_axi_rlast_i          in         1                last beat of the burst
m_axi_rvalid_i         in         1                read data valid
m_axi_rready_o         out        1                read data ready
irq_done_o             out        1                job done interrupt, level
irq_error_o            out        1                job error interrupt, level
irq_cnt_ovf_o          out        1                counter overflow interrupt, level
irq_trace_full_o       out        1                trace full interrupt, level
=====================  =========  ===============  ===============================================

Software
--------

``sw/vtm_regs.h`` gives the register offsets, fields and encodings as C macros; ``sw/vtm_driver.h``
and ``sw/vtm_driver.c`` are a small driver (ring set-up, descriptor write, doorbell, completion by
polling or interrupt status, status read, abort and drain, bandwidth regulation, counters,
trace read-out and capture) that accesses registers and memory only through callbacks supplied
by the caller; ``make run-sw_driver`` checks both (:doc:`testplan`).
