vtm_rot_replay (Rotation replay)
================================

RTL folder: ``rtl/replay`` (file list ``rtl/replay/replay.f``). One instance per QR engine. This
page gives the unit's contract and its microarchitecture.

Function
   Applies the rotations of a group's H, recorded by the QR engine as a direction record, to the
   group's further y vectors (``TILE_Y`` tiles), bit-exact with the QR engine's own y path
   (``spec/qr``, section "Direction record", paragraph "Replay"). It has no vectoring, no coarse
   rotation at the input and no R output.

Interfaces (names fixed)
   - Parameter ``REC_DEPTH``: record entries, a power of two from 2 to ``REC_DEPTH_MAX`` (8),
     checked at elaboration.
   - ``qr_rep_valid_i``, ``qr_rep_ready_o``, ``qr_rep_rec_i`` (``vtm_qr_pkg::vtm_dirrec_t``),
     ``qr_rep_hdr_i`` (``vtm_tile_hdr_t``, the header of the record's ``TILE_H`` tile): one
     record per ``TILE_H`` tile with ``group_last`` = 0.
   - ``tb_rep_valid_i``, ``tb_rep_ready_o``, ``tb_rep_data_i`` (``vtm_rep_in_t``): one y vector of
     a ``TILE_Y`` tile per transfer, from the tile buffer.
   - ``rep_dist_valid_o``, ``rep_dist_ready_i``, ``rep_dist_data_o`` (``vtm_rep_vec_t``): one z
     vector per transfer, to the distributor.

Direction record and record entries
   The record is ``vtm_qr_pkg::vtm_dirrec_t`` (554 bits, layout in ``spec/qr``): the sizes
   ``nr`` and ``nt`` and, for every vectoring, its direction bits (``im[j][i].dir``,
   ``re[j].dir``) and, for the Im passes, the coarse flag (``im[j][i].coarse``). It holds nothing
   else. The bookkeeping that ties a record to its vectors is the job manager's (``vtm_pkg``,
   section "Rotation replay"):

   - A group with more than one tile holds a record entry of its engine: the job manager
     allocates the entry index ``hdr.rec`` when it dispatches the group's ``TILE_H`` tile and
     flips that entry's generation bit ``hdr.rec_gen``; every tile of the group carries both. It
     frees the entry when the distributor reports the group's last vector, or when the owning
     job context is freed with the group still open (all dispatched tiles have retired then).
   - The replay stores a record at entry ``qr_rep_hdr_i.rec`` together with
     ``qr_rep_hdr_i.rec_gen``, and applies entry ``hdr.rec`` to a y vector only when the stored
     generation equals the vector's ``hdr.rec_gen`` (and the entry has been written since
     reset). A vector whose record has not arrived yet (the engine emits a record late in its
     tile) waits at the input; a vector never uses the record of the entry's previous group,
     even one left open by an abort.
   - The replay uses the record's ``nr`` and ``nt`` (the same as those of the group's
     ``TILE_Y`` headers, which share the descriptor's sizes).
   - An entry is not written while vectors of its previous group are still inside the replay:
     the job manager frees it only after those vectors have left the distributor. The replay does
     not check this (it cannot see the group's vectors that have not arrived yet).

Contract
   - At least one y vector every 4 cycles, sustained, for every size 1 <= NT <= NR <= 4.
   - ``qr_rep_ready_o`` never depends on ``tb_rep_*`` or ``rep_dist_*``: it is constant 1, every
     record has an entry of its own, so the store never refuses one and never stalls the QR
     engine.
   - z vectors leave in the order the y vectors arrived, each with its header, ``vec``, ``last``
     and ``err`` unchanged. A vector with ``err`` set is processed like any other (its z is then
     don't-care) and leaves in its place.
   - ``rep_dist_data_o`` holds while valid and not ready; back-pressure reaches the input
     (``tb_rep_ready_o`` low), nothing is dropped.
   - z bit-exact with ``vtm_model_replay`` (``dv/model/vtm_model.h``) for every record of
     ``vtm_model_qr`` and every y.

Reference model
   ``vtm_model_replay(nr, nt, dirrec, y, z)`` applies a record produced by ``vtm_model_qr`` to
   one y vector; ``make run-model_qr`` checks it against the z that ``vtm_model_qr`` computes for
   the same y.

Microarchitecture
-----------------

Files: ``rtl/replay/``, one module per file. ``vtm_rep_pkg.sv`` (beat format, Re-pass modes,
unity constant, stage map, z conversion, latencies and the schedule), ``vtm_rot_replay.sv``
(top: store flags, input register, issue on the grid, output buffer), ``vtm_rep_pipe.sv`` (the
pipeline: the passes and the z stage), ``vtm_rep_ser.sv`` (serializer), ``vtm_rep_rot2d.sv``
(2D rotation processor), ``vtm_rep_rotre.sv`` (4D / Householder 3D / 2D rotation processor),
``vtm_rep_imdir.sv`` and ``vtm_rep_redir.sv`` (a
pass's slice of the direction store), ``vtm_rep_turn_rp.sv`` and ``vtm_rep_turn_pr.sv``
(corner turns), ``vtm_rep_dly.sv`` (beat delay), ``vtm_rep_zcol.sv`` and ``vtm_rep_zfifo.sv``
(z stage and its row stores), ``vtm_rep_obuf.sv`` (output buffer). The micro-rotations and
the compensation are the QR engine's own modules (``rtl/qr``), the ones its processors use:
``vtm_qr_mrot`` (one micro-rotation) as a rotation only (``VEC`` = 0: the direction bits come
with the beat; no vectoring, no coarse-rotation decision, no direction registers), on the
replay's word width (``CW``: 23 bits in the 2D processors, 24 in the Re-pass processor), with
the kinds that reach each stage (``IN_*``) and, in the Re-pass processor, the lanes a mode does
not use don't-care (``LIVE``, below); ``vtm_qr_csd`` in its one-stage form on an accumulator of
IN_W + P bits (``ACC_W``; every constant is at most 1, so the exact product fits), where the
unity constant takes the word itself. Every carry-propagate add of both is a ``vtm_qr_add``
(``ADD_BK``), a Brent-Kung carry network (about 2 W prefix cells) in place of the Kogge-Stone
network (about W log2 W cells) into which the layout flow maps an inferred adder; the negation
of the 2D processors' inverse coarse rotation uses it too. The words are those of the
engine's y path by construction (the same terms, rounding and sums in the same module; only
the adder's structure and the gating differ, which change no bit), and the unit tests compare
every z with ``vtm_model_replay`` and with the engine's own y path in ``vtm_model_qr``.
The RAMs are ``vtm_ram_1r1w``. Assertions:
``dv/checkers/vtm_rot_replay_chk.sv`` (ports, record gate, order) and
``dv/checkers/vtm_rot_replay_pipe_chk.sv`` (issue grid, shared processors, z row stores),
bound by ``dv/checkers/vtm_rot_replay_bind.sv``.

Beats
   A y vector enters the pipeline as row beats on consecutive cycles, row i in beat i (its real
   and imaginary W words, Q6.15). Im passes work on row beats. A Re pass works on the real
   vector of one part, so a corner turn in front of it gathers the rows and sends two part
   beats (all real parts, then all imaginary parts), and one behind it turns them back into row
   beats. Vectors enter at most one per 4 cycles.

Rows leave when final
   Row j is final after RE j (row 3 after IM 3): no later pass of the table touches it. The turn
   behind RE j hands row j to the z stage and sends only rows j + 1 .. 3 on, so IM 1 sees rows
   1 .. 3, RE 1 the real vector of rows 1 .. 3, IM 2 rows 2 and 3, RE 2 the pair (row 2, row 3),
   IM 3 row 3. No pass carries rows it cannot change. In the z stage each finished row is
   converted to Q5.10 (z[i] = sat(rs(w, 5), 16)) and waits in an in-order store
   (``vtm_rep_zfifo``, a ``vtm_ram_1r1w`` of 19, 9 and 3 entries for rows 0, 1, 2: the
   vectors that can be between the row's end and row 3's, plus one; the pointers wrap at the
   depth, and an access at a pointer outside it, possible only in the state before the first
   reset, is dropped) until row 3 is final; one cycle later the vector's z (entries at and above
   the record's nt set to 0) goes into the output buffer. The record's nt is read from its own
   store slice in the cycle row 3 is final (the entry is not rewritten while a vector of its
   group is inside).

Processors and the schedule
   Per vector the passes need 12 2D rotations of a row or a part pair (IM 0 four, IM 1 three,
   IM 2 two, IM 3 one, RE 2 two) and four Re-pass rotations (RE 0 and RE 1, two parts each), at
   one vector every 4 cycles. Four processors serve the seven passes, each busy in every cycle
   of the interval:

   - processor A (``vtm_rep_rot2d``): IM 0;
   - processor R (``vtm_rep_rotre``): RE 0 and RE 1;
   - processor B (``vtm_rep_rot2d``): IM 1 and IM 3;
   - processor C (``vtm_rep_rot2d``): IM 2 and RE 2.

   Every vector issues on a common 4-cycle grid (a multiple of 4 cycles after the previous
   one, or, when that one issued more than ``REP_T_SPAN`` = 103 cycles before and so has left
   every processor, on a grid of its own). The cycle at which a pass's first beat reaches its
   processor is then a fixed offset from issue, and the schedule in ``vtm_rep_pkg`` adds, where
   a pass would land on cycles of the interval its processor's other pass uses, the register
   delay (``vtm_rep_dly``) that moves it onto the free ones; in front of IM 1 it takes the delay
   (0 .. 3) that makes the last pass start soonest. With the processor latencies of 9 and 24
   cycles the delays are 3 cycles in front of RE 2 and none in front of IM 1, RE 1 and IM 3.
   A shared processor takes the beat of whichever of its two inputs is valid (the grid makes
   them disjoint; the pipeline checker asserts it) and marks it in the beat's tag, by which its
   result goes on. Offsets from issue of the first beat at each
   processor (``REP_T_*``): IM 0 1, RE 0 14, IM 1 40, RE 1 52, IM 2 78, RE 2 92, IM 3 103;
   rows final at 39, 77, 102 and 112.

   The latency is the same for every size. The rows of a vector are never mixed with rows at and
   above the record's nr. A word that no later pass and no z reads is don't-care, and the
   processors compute it without the gates a pass-through would need. Don't-care are: every
   row at and above nr, and every row of an Im pass the size lacks (IM j is absent only for
   j >= nt and touches rows j and above, none of which reaches z; no Re pass after it mixes them
   back). A row that an absent Re pass would pass must pass unchanged where it is below nt:
   row 0 in RE 0 of 1 x 1, row 1 in RE 1 of 2 x 2, row 2 in RE 2 of 3 x 3. Where a word passes
   unchanged, the micro-rotation terms are zero and the compensation takes the unity constant
   (csd(x, 1) = x exactly), so it is bit for bit what went in. So processors A and B rotate
   every beat (no idle gating, K2 alone), processor C keeps the pass-through (RE 2 of 3 x 3),
   and the Re-pass processor keeps it for lane 0 only. Planted in copies, a processor C
   without the pass-through fails ``make run-tb_replay_random`` on 3 x 3 z[2] only, and a 4D
   term left on in a 2D Re pass fails it on 2 x 1.

   - 2D rotation processor (``vtm_rep_rot2d``): on 23-bit words (Q7.15: the 2D operation never
     exceeds 79.6, specification, "Number formats and word lengths"), 16 micro-rotations, two
     per register stage (8 stages, each two chained ``vtm_qr_mrot`` of two lanes: one 23-bit
     add per word and micro-rotation, whose add/subtract control is the direction bit), the K2
     compensation (``vtm_qr_csd``, one stage: carry-save tree and one 39-bit add, the result
     registered), then, combinational from that register, the output inverse coarse rotation
     (negation when the beat's coarse flag is set: the word inverted, plus one as an
     incrementer) and saturation to W, registered by the consumer (a turn, a delay or the z
     stage). 9 cycles from input to result. Processor C (parameter ``IDLE``) rotates an IM 2
     row beat i with ``im[2][i]`` when 2 < nt and i < nr, else passes it through, and the RE 2
     part beats with ``re[2]`` (2D) when the size has that pass, else passes them through;
     processors A and B rotate every beat with its row's bits (rows they would pass through are
     don't-care, above).
   - Re-pass processor (``vtm_rep_rotre``): the 23 stages of the 4D sequence, one
     ``vtm_qr_mrot`` of four lanes per stage (each output one four-operand sum: two carry-save
     levels, one carry-propagate add; the beat's mode selects the terms in which the kinds
     differ); a Householder 3D or 2D operation runs on the stages that hold the first use of
     each shift, the other stages pass its live lanes through. Lane k is live in the modes with
     m >= k (lane 0 also in none); a term is gated off only where a live mode must not see it,
     so a lane beyond the mode's m + 1 is don't-care, and every term a live lane takes from it
     is gated off in that mode. Compensation of lane k by the constant of the beat's mode among
     those with m >= k (lane 0: unity, K2, K3, K4; lane 1: K2, K3, K4; lane 2: K3, K4; lane 3:
     K4), aligned to the largest constant's fraction (one stage; the unity constant takes the word
     itself, no tree), then saturation to W, combinational from the compensation's result
     register. 24 cycles. RE 0 uses lanes 0 .. 3 for rows 0 .. 3 (mode
     4D, Householder 3D, 2D or none by nr); RE 1 lanes 0 .. 2 for rows 1 .. 3 (Householder 3D,
     2D or none), lane 3 unused. Direction bits: stage 0's come with the beat from the pass's
     store read; every stage registers the next stage's three bits from the RE 0 and RE 1
     store entries (flops, below) by the pass and entry that travel with the beat, so only the
     current stage's bits travel (69 flops instead of the 759 of bits carried down the
     stages).

   No processor has vectoring, an input coarse rotation or direction registers of its own: the
   2D processors' bits come with the beat (each stage passes on only the bits of the stages
   after it), the Re-pass processor's from the store entries stage by stage.

Direction store
   One ``vtm_ram_1r1w`` of REC_DEPTH entries per pass, each holding only that pass's fields of
   the record, and one holding nt for the z stage, all written in the cycle a record arrives at
   its entry. Each pass needs its fields at a different time, so each has its own read port; a
   pass reads its entry once per vector, in the cycle before the vector's first beat reaches
   its processor (the read data holds for the vector's beats). Per-pass entries (NR_MAX =
   NT_MAX = 4, bits): IM 0 72, IM 1 54, IM 2 36, IM 3 18 (per row: rotate flag, coarse flag, 16
   direction bits); RE 0 71 and RE 1 48 (mode, direction bits in the Re-pass processor's stage
   order: for a Householder 3D or 2D record the bits of micro-rotation n are placed on the
   stage that performs it, when the record is written), RE 2 18 (mode, 16 bits); nt 3. At
   REC_DEPTH 8 these are 2,560 bits, under the 4,096 bits above which the RAM wrapper uses a
   macro, so they are flops (the act flags of IM 0, 1 and 3, which processors A and B do not
   use, are removed by synthesis). The RE 0 and RE 1 slices are flops of their own (not a RAM
   wrapper: every stage of the Re-pass processor reads them); their registered read gives the
   mode and stage 0's bits. Per entry a generation flop and a written flag (reset to 0) are
   set with the record.

Input, issue and order
   A y vector is taken into a one-entry input register whenever it is empty or its vector
   leaves (``tb_rep_ready_o`` comes from flops only). The vector enters the pipeline (issue)
   when its entry's written flag is set and the stored generation equals ``hdr.rec_gen``, the
   serializer is free (its last row is leaving), the output buffer has a free slot and the grid
   allows it (a saturating count of the cycles since the last issue). A record written in
   cycle c matches from cycle c + 1, so the first store read of the vector sees it.

Output buffer and back-pressure
   The pipeline never stalls. A vector takes a slot of the output buffer (``vtm_rep_obuf``) at
   issue; its header, ``vec``, ``last`` and ``err`` go into that slot of a metadata RAM, its z
   into the same slot of a z RAM when the pipeline completes it (in issue order). The oldest
   completed slot is read into the RAMs' read registers, which are the output register; the slot
   is freed when the vector is taken. A vector issues only with a free slot, so the pipeline
   never has a result that cannot be stored, and a low ``rep_dist_ready_i`` reaches the input
   through the slot count. A slot is busy from issue to 3 cycles after the z is written
   (counted, read, taken), 116 cycles, so ceil(116 / 4) = 29 slots keep the input at one vector
   per 4 cycles while ``rep_dist_ready_i`` is high. The buffer has 64 slots (localparam
   ``ObufDepth``), the depth of the register-file macro the RAM wrapper maps the two arrays to
   (64 x 126 and 64 x 128 bits: two ``fakeregfile_64x64`` each); with 29 to 32 slots they would
   be arrays of at most 4,096 bits, which the wrapper keeps in flops.

Latency and throughput (as designed; the same for every size)
   - Interval: one y vector every 4 cycles, sustained, for every NR x NT, while
     ``rep_dist_ready_i`` is high.
   - Issue to ``rep_dist_valid_o``: 115 cycles (``REP_LATENCY`` + 2): the z of a vector is
     written 113 cycles after its issue (row 3 final at 112), then counted and read.
   - Input transfer to output transfer: 116 cycles with the record stored, the serializer free,
     no vector inside (or the input on the grid) and ``rep_dist_ready_i`` high; up to 3 cycles
     more for a vector that waits for the grid of the vectors inside.

   ``make run-tb_replay_perf`` (seed 307) measured 4.000 cycles per vector in and out for every
   size 1 x 1 .. 4 x 4 (one group of 200 vectors, and groups interleaved over the entries), and
   an input-to-output latency of 116 cycles for one group (124 with the two-stage compensation
   before, 127 before that), 119 in the interleaved streams (a vector whose record arrives later
   waits for the grid of the vectors inside); ``make run-tb_replay_perf_rd4`` (seed 317) the
   same interval with REC_DEPTH = 4, latency 116 or 119.

Choices where the contract leaves room
   - ``qr_rep_ready_o`` is constant 1 (the entry scheme leaves nothing to wait for).
   - A vector with ``err`` waits for its record like any other (the engine emits the record of
     an errored ``TILE_H`` tile by the same rule), so its z is computed from known bits.
   - Fixed 4-cycle interval for every size: a vector of NR < 4 still takes every pass.
   - Rows beyond NR_MAX = 4 or Re passes of more than 3 components (next release, NR_MAX = 8:
     split vectorings in the pass table) are rejected at elaboration, as is a schedule in which a
     shared processor would need a delay outside 1 .. 3 cycles.

Assertions
   ``vtm_rot_replay_chk``: handshake stability on the three ports (``vtm_hs_chk``); record and
   vector entries below REC_DEPTH, record sizes legal; ready, valid and the output fields known
   out of reset (z only for a vector without ``err``); the record input never refused; a vector
   enters the pipeline only when a shadow of the store kept from the record port holds its
   entry's record of its generation, and at most one every 4 cycles; every output vector is the
   oldest accepted input vector not yet sent (order, nothing dropped, duplicated or invented);
   at most ``ObufDepth`` + 1 vectors inside (input register and the buffer's slots).
   ``vtm_rot_replay_pipe_chk`` (in ``vtm_rep_pipe``): issues on the grid; the two inputs of each
   shared processor never valid together; the z stage's row stores read only with a row
   waiting and never holding more than the schedule's count; every vector completes, in order,
   ``REP_LATENCY`` cycles after its issue; at most the latency's worth of vectors inside.

Area
   Target 120,000 cells (``make syn-unit UNIT=vtm_rot_replay``, macro-cell parameters). Before
   this design: 262,324 cells (``make synth``, the unit's instance) and 240,409 (``make syn-unit
   UNIT=vtm_rot_replay``, efd8cb0). The design before this change (dc8b713): 139,447 cells after
   the floorplan and 4 register-file macros, WC setup +425.0 ps (``make syn-unit
   UNIT=vtm_rot_replay``, 1 h 3 min). This design, in two steps, each measured by ``make
   syn-unit UNIT=vtm_rot_replay`` on a ``git archive`` copy of the commit:

   - c745e73 (own micro-rotation and compensation units, don't-care gating, Q7.15 2D words,
     Brent-Kung adders, Re-pass direction bits from the store, exact z row stores): 122,444 cells
     after the floorplan (122,030 after synthesis), 4 macros; WC setup +373.4 ps (Re-pass
     processor, a stage's direction bit register into the next stage's word register, logic
     depth 30), BC setup +1,134.8 ps; BC hold -1.9 ps into a macro's write-data pin before the
     clock tree, as before; 14 minutes.
   - cab6906 (the final logic; later commits change comments only; one-stage compensation with
     the unity constant bypassing the tree, serializer rows 1 .. 3, latency 116): **119,387 cells
     after the floorplan** (118,978 after synthesis) and 4 register-file macros (the output
     buffer), under the 120,000 target by 613 cells; WC setup +374.1 ps (Re-pass processor, a
     stage's direction bit register into the next stage's word register, logic depth 32), BC
     setup +1,132.2 ps, no failing endpoint; BC hold -1.9 ps into a macro's write-data pin before
     the clock tree, as before (the floorplan has no clock tree and no hold fixing); about
     25 minutes on the loaded machine, at most 0.9 GB.
   - 46a38bb (the QR engine's micro-rotation and compensation modules in place of the replay's
     own copies: ``vtm_qr_mrot`` with ``CW``, ``LIVE``, ``ADD_BK``; ``vtm_qr_csd`` with
     ``ACC_W``, ``ADD_BK`` and the unity bypass; the words and the latency, 116, unchanged):
     **114,269 cells after the floorplan** (113,860 after synthesis) and 4 macros, 5,118 fewer
     than cab6906 measured by the same target in the same session (119,387, 118,978: both on
     ``git archive`` copies, about 70 minutes each on the loaded machine), under the 120,000
     target by 5,731; WC setup +239.3 ps (2D processor B, a micro-rotation stage's word
     register into the next one's, logic depth 37), BC setup +1,127.5 ps, no failing endpoint.
     The cells go mostly in the compensation: ``vtm_qr_csd``'s digit terms carry no sign
     extension (the word with its sign bit inverted, the offsets in one constant operand),
     where the replay's copy extended every term across its accumulator. Not run
     hierarchically (no per-part figure of this commit).

   Cells per part, hierarchical synthesis (``make syn-unit UNIT=vtm_rot_replay
   SYN_UNIT_HIER=1``: parts above the keep size are kept as modules and not optimised across
   their boundaries, so the total is above the flat run's; used for the breakdown only):

   ===============================================  =====================  =====================
   Part                                             dc8b713 (before)       c745e73
   ===============================================  =====================  =====================
   Re-pass processor R (RE 0 and RE 1)              71,906                 70,827
   R: its 23 micro-rotation stages                  52,655                 53,208
   R: its 4 compensation units                      8,716                  6,979
   R: its registers and stage logic                 10,535                 10,640
   2D processor A (IM 0) (its 2 compensations)      19,403 (2,742)         11,865 (2,362)
   2D processor B (IM 1, IM 3)                      19,600 (2,742)         11,865 (2,362)
   2D processor C (IM 2, RE 2)                      19,106 (2,742)         12,443 (2,392)
   z stage with its row stores                      10,635                 6,773
   serializer, turns, delays, store slices          20,529                 15,189
   top: input register, flags, buffer control       1,144                  1,142
   total after synthesis                            162,330                134,849
   after the floorplan                              162,383                134,853
   WC / BC setup slack (ps)                         +641.1 / +1,182.0      +489.7 / +1,176.1
   ===============================================  =====================  =====================

   The final commit was not run hierarchically (no synthesis slot in time); against c745e73 it
   changes the compensation units (one stage: the two carry-save registers of each of the 10
   units go, 812 flops) and the serializer (32 flops): 3,057 cells fewer in the flat run
   (after the floorplan).

   Where the cells went before: the flow maps every inferred adder to a Kogge-Stone carry
   network (a 2D processor's 32 adds took most of its 16,661 cells besides the compensation),
   and every datapath register with an enable costs the flop and about two gates (the library
   has no enable flop). A Brent-Kung network (``vtm_qr_add``) does the same add with about
   half the prefix cells at a few more gate levels, which the 2 ns clock has room for. The
   Re-pass processor's stages hardly changed: their cells are the two carry-save levels and the
   terms of four lanes, and the synthesis had already made their adds small.

   Processors. The four processors cannot become fewer at one vector per 4 cycles: at 4 x 4,
   processors A, B and C are busy in all 4 cycles of the interval (IM 0: 4 row beats; IM 1 and
   IM 3: 3 + 1; IM 2 and RE 2: 2 + 2), each with all 16 micro-rotations, so the 384 two-operand
   micro-rotation adds a vector needs (12 2D rotations of 2 words x 16) take the 96 adders of
   three 2D processors exactly; processor R is busy in all 4 cycles (RE 0 and RE 1, two part
   beats each) with 286 of its 368 lane-stage sums per interval in use (RE 1's Householder 3D
   uses 17 of the 23 stages and 3 of the 4 lanes). Fewer processors would need more adders per
   processor or a longer interval.

What was run
   - With the QR engine's modules in place of the replay's copies (46a38bb): ``make
     lint-verilator-<top> lint-slang-<top>`` for ``vtm_rot_replay``, ``vtm_qr_engine``,
     ``vtm_top_testchip`` and ``vtm_top_macro``, ``make lint-format``, ``make
     elab-vtm_rot_replay``, ``make mutants-check``: clean; the 14 ``tb_replay_*`` tests (REC_DEPTH 8 and 4) pass, ``tb_replay_perf`` printing
     4.000 cycles per vector in and out and latency 116 (119 interleaved) as before; ``make
     run-tb_qr_csd`` passes on the replay's compensation configurations. Equivalence (Yosys to
     an AIG, ABC ``iprove``): each of the Re-pass processor's 23 micro-rotations and of the 2D
     processors' 16 shifts (with and without ``IDLE``) equals the deleted ``vtm_rep_mrot`` on
     every input, all lanes; the compensation of the Re-pass processor's lanes 2 and 3 (K3 /
     K4, K4) equals the deleted ``vtm_rep_csd`` (Yosys ``sat``, two steps from the zero state:
     the result register loads a function of that step's inputs only); lane 1's proof (K2 / K3
     / K4) did not finish in 7 minutes and is undecided; lane 0's and the 2D processors'
     configurations are ``tb_qr_csd``'s (every code). On the test chip (one build, ``make
     build/<BUILD>/dv-top/testchip/Vvtm_top_tb``, then the runs with their fixed seeds):
     ``top_replay_random``, ``top_replay_store_full``, ``top_replay_abort``,
     ``top_replay_rd_err`` and ``top_e2e_4x4_qam64`` pass. Planted in a copy of ``vtm_qr_mrot``
     (lane k counted live only in kinds of more than k + 1 operands): ``make
     run-tb_replay_random`` fails (13,981 z mismatches). Not run: the macro-cell top-level tests
     (no large-build slot before the end of the session).
   - Before: ``make lint-verilator-vtm_rot_replay lint-slang-vtm_rot_replay``: nothing reported;
     Verible format check of every file of ``rtl/replay``: clean; ``make elab-vtm_rot_replay``:
     clean; ``make mutants-check``: every fault applies.
   - Unit tests of ``dv/tests/replay`` against ``vtm_model_replay`` (and ``vtm_model_qr``), both
     checkers bound: ``make run-tb_replay_<test>`` for directed, random, late, gen, stall, reset
     and perf, at REC_DEPTH 8 and (suffix ``_rd4``) 4: all 14 pass on the final RTL.
     ``make run-model_qr`` passes. Lint of the tops that hold the replay (``make
     lint-verilator-vtm_top_macro lint-slang-vtm_top_macro``, the same for
     ``vtm_top_testchip``, and ``vtm_dbg``, which sizes a count by ``rep_latency()``): nothing
     reported.
   - Top level (``top_replay_*`` and the others): not run on this design. The top-level
     simulator build waited for the shared build lock (held by other builds) and could not have
     finished with its tests before the deadline; it was stopped. The replay's ports, handshakes
     and record rules are unchanged; its latency is 8 cycles shorter (the distributor merges in
     tile order whatever the latency; the debug unit sizes its count by ``rep_latency()``).
   - Planted bugs, each in a copy of ``rtl`` in the build folder run through
     ``TB_REPLAY_RTL_F`` with ``make run-tb_replay_random``: the adder's down-sweep skipping
     every other node (fails, 14,712 z mismatches; a first try, the down-sweep starting one
     level lower, changed no used carry for the widths in use and passed: it is equivalent);
     a 4D term of lane 1 left on in 2D mode (fails, 10,725 mismatches from 2 x 1 on);
     processor C without its pass-through (fails on 3 x 3 z[2] only, 1,246 mismatches); each on
     the final logic. Mutant rp03 of
     ``dv/mutants/vtm_mutants.tsv`` is the first of these.
