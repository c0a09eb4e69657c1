vtm_dbg (Debug and observability)
=================================

RTL folder: ``rtl/dbg``. This page gives the unit's contract and its microarchitecture. The
registers are those of :doc:`../registers`, sections "Performance counters", "Trace" and
"Capture".

Function
   Performance counters (busy, stall by cause, vectors, discarded paths used, relaxed-rule fills,
   AXI beats and cycles, gated clock cycles per QR engine and lane, throttled cycles per ring),
   a trace RAM of time-stamped job and tile events, and a capture port
   that freezes one chosen vector's R, z, survivor list and LLRs. Single-step of one job is built
   in the job manager (below).

Interfaces
   - The register request that ``vtm_regs`` receives (address, write, data, byte strobes), and
     an answer one cycle after it; ``vtm_regs`` selects this answer for offsets at and above
     0x400.
   - Interrupt events (single-cycle pulses) to ``vtm_regs``: counter overflow (IRQ_STATUS bit 2)
     and trace full (bit 3).
   - Observed only: the AXI handshakes at the ports of ``vtm_top``; descriptor beats, tile
     commands, the tile buffers' element handshakes, the QR engines' output handshakes (header
     and last flag), the distributor's lane valids and vector, the lanes' output handshakes with
     their survivor lists.
   - Status outputs that units drive for it because the event is internal to them:
     ``vtm_job_mgr`` (``jm_dbg_evt_o``: job start with context and tag, job completion with tag
     and status, descriptor error, abort accepted, per ring), ``vtm_rz_dist``
     (``dist_dbg_no_credit_o``, ``dist_dbg_no_slot_o``), ``vtm_lane`` (``lane_dbg_starved_o``,
     ``lane_dbg_dp_hold_o`` and the survivor list ``lane_cap_surv_o``). The ring states come
     from the job manager's state outputs to ``vtm_regs``.
   - The observed handshakes and status levels arrive as one packed struct,
     ``vtm_dbg_evt_t`` (``vtm_dbg_pkg``), that ``vtm_top`` gathers: the AXI handshakes, the
     last descriptor beat, the distributor's stall status, per engine a ``vtm_dbg_eng_evt_t``
     (tile command, tile buffer to QR engine with first and last flags, tile buffer to
     rotation replay with the last flag, QR engine output with its last flag, QR engine
     direction record to the replay, replay output with its last flag) and per lane a
     ``vtm_dbg_lane_evt_t`` (distributor valid, output handshake with ``dp_used`` and
     ``relaxed_fills``, starved and discarded-path hold), each with the unit's ``gated`` flag
     (``vtm_cg_ctrl``: the clock gate suppresses the edge closing this cycle), and per ring the
     ``throttled`` level of the job manager's token bucket (``jm_dbg_throttled_o``). The struct
     is sized for QR_LIMIT
     engines and LANES_LIMIT lanes; the entries of engines and lanes that are not built are 0
     and not read. ``vtm_dbg`` passes it whole to ``vtm_dbg_evt`` and takes the handshakes of
     the trace sources and the capture from it; the tile headers (tile command, each QR
     engine's and each replay's output), the descriptor beats, the job events, the ring states
     and the capture data are ports of their own.
   - The rotation replay's counter events are formed in ``vtm_dbg_evt`` from the replay's three
     handshakes: busy while the count of y vectors taken from the tile buffer (``tb_rep_*``)
     exceeds the count of z vectors taken by the distributor (``rep_dist_*``); starved when the
     replay is ready and the tile buffer offers no y vector; blocked when an output is offered
     and the distributor is not ready; QR engine blocked by the direction store when a record
     is offered (``qr_rep_*``) and not accepted (never, in this design: the replay's record
     ready is constant 1). Group done (trace kind REP_DONE, formed in ``vtm_dbg``) is the
     transfer out of the replay of the last vector of a group_last tile, with that tile's ring,
     context and first vector index. The register map's wording, "the rotation replay finished
     a group", names the replay's own output; the distributor's record-free pulse comes later
     (after the vector waited in the distributor for a lane) and carries no ring, context or
     vector index.

Contract
   - Never back-pressures the datapath: it drives no ready and no credit. Trace events pass
     through one queue register per event class and an event that finds its register full is
     counted as dropped.
   - Counters frozen and cleared together, with sticky overflow flags feeding IRQ_STATUS.CNT_OVF;
     the trace full condition feeds IRQ_STATUS.TRACE_FULL.
   - Capture honours descriptor flag 2: only vectors of a job with the flag set match.

Single-step
   Built in the job manager, not here: each ring's tile generator (``vtm_tile_gen``) offers one
   tile per STEP pulse while in step mode (ring CTRL.STEP_MODE or descriptor flag 3);
   ``vtm_regs`` drives both. The generator holds at most one step credit, also while it has no
   job, and drops it by the rules of the register map (ring CTRL, "Single-step"): outside step
   mode, on an abort that the ring accepts (the ring controller's accepted-abort pulse) and
   while the ring's job is killed. The job manager's bound checker keeps a shadow of the credit
   from those rules and compares it with the generator's request.

Microarchitecture
-----------------

Files: ``vtm_dbg.sv`` (top: job tag tables, trace event sources, window select),
``vtm_dbg_evt.sv`` (counter events), ``vtm_dbg_cnt.sv`` (counter bank and its window),
``vtm_dbg_trace.sv`` (event queue, trace RAM and its window), ``vtm_dbg_cap.sv`` (capture and
its window), ``vtm_dbg_pkg.sv`` (counter map, trace event and entry, event classes, the
observed handshakes and status levels). File list ``rtl/dbg/dbg.f``.

Parameters
   NUM_QR, NUM_LANES, NUM_RINGS, K_MAX, AXI_DW, TRACE_DEPTH of the configuration; checked at
   elaboration. TRACE_DEPTH is a power of two.

Register access
   ``vtm_dbg`` sees every register request; address bits 11:10 select the counter (01), trace
   (10) or capture (11) window, and only that block takes the request. Each block decodes the
   offset, performs the write at the end of the request cycle and registers its answer (read
   data and slverr); ``vtm_dbg`` registers the window number and selects the block's answer in
   the next cycle; ``vtm_regs`` selects that for the debug windows. The wide read multiplexers
   (80 counters, 120 capture words) therefore end in a register and only a 3-to-1 and a 2-to-1
   multiplexer lie between those registers and the response register of ``vtm_apb_cdc``.
   Writes honour PSTRB per byte.

Counter events (``vtm_dbg_evt``)
   Occupancy trackers, each a small up/down counter fed by handshakes: read bursts outstanding (AR
   taken minus RLAST taken), write bursts outstanding (AW taken minus B taken), tiles held by each
   tile buffer (tile command taken minus last element taken) and each QR engine (first element taken
   minus last output vector taken), y vectors held by each rotation replay (y vector taken from the
   tile buffer minus z vector taken by the distributor), vectors held by each lane (distributor
   valid minus output taken). From them and the handshakes of the cycle it forms CNT_NUM increments
   (1 or 0; the lanes' ``dp_used`` and ``relaxed_fills`` per delivered vector) and registers them.
   The GATED counters (engine offset 10, lane offset 7) count the ``gated`` flags and the
   THROTTLED counters of the rings (index 80 + r) the ``throttled`` levels, as conditions like
   the others: freeze, clear, preload and overflow work on them unchanged.
   Every counter sees its events with the same delay (one register), so RUN = 0 freezes a consistent
   snapshot.

Counter bank (``vtm_dbg_cnt``)
   Only the counters of built engines and lanes have flops (a constant map,
   ``vtm_cnt_mapped``). Each counter is one 32-bit adder stage: count plus its registered
   increment, with the carry out setting the sticky flag. Priority in one cycle: CLEAR, then a
   register write (loaded per byte), then the increment while RUN is 1. An overflow event
   (any carry) is registered and sent as a pulse.

Trace (``vtm_dbg_trace``)
   Sources are grouped in classes (DESC, START, END, ABORT and descriptor errors, TILE, STATE,
   then QR_DONE and REP_DONE per engine, then THROTTLE); per-ring classes have one source per
   ring. A THROTTLE event is a change of a ring's ``throttled`` level (``vtm_dbg`` keeps the
   previous level per ring): argument 1 when it rose, 0 when it fell. The class is the last, so
   the arbitration among the other classes is the same as without it; its filter bit is KINDS
   bit 9, off at reset (register map, TRACE_FILTER). In the
   cycle after an event (the sources are registered in ``vtm_dbg``) each class filters its
   sources by TRACE_FILTER and loads the lowest passing one, with the timestamp, into its queue
   register; the register takes a new event in the cycle it is granted. A round-robin arbiter
   (``vtm_rr_arb``) grants one queued class per cycle into the write register, which writes the
   RAM in the next cycle. Since the RAM's write port is never busy, a queue register waits at
   most NCLS - 1 cycles. Dropped events (a second passing source of a class, or a full queue
   register) are counted per class, registered, summed in the next cycle and added to the
   saturating TRACE_DROPPED in the one after, so no long adder chain is in one cycle.

   An entry has 76 bits (timestamp 32, kind 4, ring 3, engine 1, tag 16, argument 20), kept in
   two ``vtm_ram_1r1w`` of TRACE_DEPTH entries side by side: 64 bits and 12 bits, same
   addresses. The write ports belong to the trace, the read ports to the register window.
   TRACE_RPTR changes (write, TRACE_DATA2 read, CLEAR) issue a read in the next cycle; the RAMs
   hold their read data until the next read, and TRACE_DATA0 - 2 read it. The layout flow maps
   arrays over 4,096 bits to register-file macros: in the macro-cell configuration both RAMs
   (2048 x 64, 2048 x 12) are macros; in the test-chip configuration (64 x 64, 64 x 12) neither
   is, and the same wrapper builds them from flops.

   Stop mode: once TRACE_COUNT reaches TRACE_DEPTH the queue takes no events and an entry still
   in the write register is discarded. Wrap mode: the write pointer runs on, the count stays at
   TRACE_DEPTH and WRAPPED is set. The trace-full pulse comes from the write that brings the
   count to TRACE_DEPTH.

   Event sources: DESC from the last descriptor beat (the tag from the descriptor's tag word,
   kept per ring as its beat passes); START, END, ABORT and descriptor errors from the job
   manager's ``jm_dbg_evt_o`` (an ABORT is kept only if the ring's state is ABORTING in the
   next cycle: an abort that the job manager accepts in the cycle in which a DRAINING ring
   reaches STOPPED has no effect on the ring and is no event); TILE from the tile command
   handshake; QR_DONE from the QR engine's last output vector handshake; STATE from a change of
   the ring state. The job tag of TILE and QR_DONE comes from the per-context tag table, written
   by START.

Capture (``vtm_dbg_cap``)
   In the cycle a distributor valid carries a vector whose tag has the capture flag and whose
   ring, job tag (per-context table) and vector index match the armed values, R (entries below
   the diagonal forced to 0), z, the sizes, the sequence number and the lane are registered
   (ARMED to PENDING). The lane's output handshake with that sequence number registers the LLRs,
   the two counters, the killed flag and the lane's survivor list (PENDING to DONE). The compare
   uses flops only (the distributor's output register, the armed values, the tag table); the
   captured values are registers with enables, and those the register map gives a reset value
   (CAP_PARAMS, CAP_COUNTS, CAP_SEQ: 0) are reset; R, z, the LLRs and the survivors are not. A
   CAP_CTRL write that arms or disarms in the cycle of a match wins (the match is ignored); a
   write that sets neither bit, or has PSTRB[0] = 0, changes nothing, so the match stands.

Timing
   Every block registers its inputs' effect within one cycle of simple logic: the widest paths
   are the counters' 32-bit add (one adder per stage), the read multiplexers (ending in the
   answer registers) and the capture match (a 20-bit and a 16-bit compare and a 16-to-1 tag
   lookup driving the enables of the captured registers). No synthesis of ``vtm_dbg`` has been
   run; its timing is not measured.

Bound checker
   ``dv/checkers/vtm_dbg_chk.sv`` with ``vtm_dbg_bind.sv``: errored answers carry data 0; no
   delivery without a holding in the occupancy trackers (rotation replays included) and at most 16
   read / 8 write bursts outstanding; counters hold while RUN is 0; the cycle counter counts by one;
   the trace fill count stays within TRACE_DEPTH and equals the write pointer until it wraps;
   trace-full is a single-cycle pulse; the queue grant is one-hot or zero; TRACE_DROPPED never
   decreases except by CLEAR; the capture states are exclusive.

What was run
   On the tree with the observed-handshake struct and the held step credit: ``make lint``
   (Verilator -Wall and slang on every lint top, ``vtm_dbg``, ``vtm_job_mgr``,
   ``vtm_top_macro`` and ``vtm_top_testchip`` among them, and the Verible format check)
   passes; ``make elab-vtm_dbg``, ``elab-vtm_job_mgr`` and ``elab-vtm_top_testchip`` pass.
   The top-level tests ``top_dbg_counters``, ``top_dbg_trace``, ``top_dbg_capture``,
   ``top_dbg_step``, ``top_dbg_pstrb``, ``top_e2e_4x4_qam64``, ``top_replay_random`` and
   ``top_errors`` pass on both configurations, ``top_dbg_cost`` and ``top_abort_lanes`` on the
   macro cell (their configurations in ``dv/mk``), with ``vtm_dbg_chk`` and
   ``vtm_job_mgr_chk`` bound. A copy of the tile generator whose step credit is never used
   up makes ``top_dbg_step`` fail on the test-chip configuration: the job manager checker's
   single-step assertion stops it at the first tile formed after a used credit.

   The move of the replay status into ``vtm_dbg_evt`` and the struct ports were checked for
   equal behaviour with Yosys (``equiv_make``, ``equiv_simple``, ``equiv_induct``) on scratch
   wrappers, one around the previous ``vtm_dbg`` with the replay logic that ``vtm_top`` had,
   one around the present ``vtm_dbg``: the counter increments, the trace event sources and
   the capture's handshake inputs are proven equal in both configurations' parameters (the
   counter bank, trace and capture blocks, unchanged, were left out). The check is not part
   of the project's make targets.

   Unit tests (``dv/mk/tb_dbg.mk``, in ``make test``): ``tb_dbg_evt_phases``, ``_random`` and
   their ``_tc`` compare every mapped counter increment of ``vtm_dbg_evt`` in every cycle with a
   model written from the register map's counter tables (the replay counters 5 to 8 under
   random replay handshakes among them); all four pass. ``tb_dbg_cap_directed``, ``_random``,
   ``_reset`` and their ``_tc`` compare every capture window answer of ``vtm_dbg_cap`` with a
   model written from the register map's capture section: ``directed`` and ``random`` pass,
   ``reset`` fails (CAP_PARAMS, CAP_COUNTS and CAP_SEQ keep the captured values through a
   reset; the register map gives them reset 0). ``tb_dbg_unit_random`` and ``_tc_random``
   drive the whole unit and compare every answer of the three windows and both interrupt
   pulses with the counter, trace and capture models composed with a trace source model and
   job tag table written from the register map's event table (ABORT kept only when the ring
   is ABORTING in the next cycle, STATE, THROTTLE, DESC with its JOB_TAG word, TILE, QR_DONE,
   REP_DONE with their context's tag); both pass. Coverage with these tests (``make
   coverage-report``): ``vtm_dbg``, ``vtm_dbg_evt`` and ``vtm_dbg_cap`` at 100 % of lines and
   branches. The five testbenches share one driver file, ``dv/tests/dbg/dbg_tb_drv.svh``
   (included beside their models): the test name, seed and watchdog, the random source, the
   error count, the comparison of a window answer with its model's, the item queue of the
   window benches (requests, idle runs, resets, knobs) and, for ``tb_dbg_evt`` and
   ``tb_dbg_unit``, the generator of the observed handshakes.

   Not run on this tree: ``make elab-vtm_top_macro`` and the other top-level tests. The
   replay status inputs (counters 5 to 8 of each engine, REP_DONE) are checked only with jobs
   that send no TILE_Y tile (``top_dbg_counters``: REP_STARVED equal to CYCLES, the others 0);
   no test compares them under replay traffic. The trace ABORT and ERROR events are not
   compared by these tests. No synthesis or timing run covers the unit.
