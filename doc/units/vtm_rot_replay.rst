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
unity constant, stage maps, latencies), ``vtm_rot_replay.sv`` (top: store flags, input register,
issue, the pass chain), ``vtm_rep_ser.sv`` (serializer), ``vtm_rep_im_pass.sv`` and
``vtm_rep_re_pass.sv`` (one pass each, with its slice of the direction store),
``vtm_rep_rot2d.sv`` and ``vtm_rep_ms2d.sv`` (2D rotation processor and its stage),
``vtm_rep_rotre.sv`` and ``vtm_rep_msre.sv`` (4D / Householder 3D / 2D rotation processor and
its stage), ``vtm_rep_turn_rp.sv`` and ``vtm_rep_turn_pr.sv`` (corner turns),
``vtm_rep_zout.sv`` (z output stage), ``vtm_rep_obuf.sv`` (output buffer). The gain compensation
uses the QR engine's shift-add unit ``vtm_qr_csd`` and the arithmetic helpers of ``vtm_qr_pkg``;
the RAMs are ``vtm_ram_1r1w``. Assertions: ``dv/checkers/vtm_rot_replay_chk.sv``, bound by
``dv/checkers/vtm_rot_replay_bind.sv``.

Beats
   A y vector travels through a fixed pipeline as NR_MAX row beats on consecutive cycles, row i
   in beat i (its real and imaginary W words, Q6.15), whatever its size. A vector therefore
   occupies 4 cycles of every stage, which is the unit's interval for every size; vectors enter
   at most one per 4 cycles. Im passes work on row beats. A Re pass works on the real vector of
   one part, so a corner turn in front of it gathers the four rows and sends two part beats (all
   real parts, then all imaginary parts; the other two beat slots stay empty), and one behind it
   turns them back into row beats.

Pass chain
   In the order of the pass table (``spec/qr``, rule behind the table): for j = 0 .. NT_MAX-1
   the Im pass j, then, where NR_MAX-1-j >= 1, the Re pass j. For a record whose size has fewer
   passes, the passes it lacks (and the rows a pass does not touch) pass their words through
   unchanged: the micro-rotation terms are forced to zero and the compensation tree takes the
   unity constant (csd(x, 1) = x exactly), so the words are bit for bit what went in and the
   latency is the same for every size. The rows of a vector are never mixed with rows at and
   above the record's nr.

   - Im pass j (``vtm_rep_im_pass``): a 2D rotation processor (``vtm_rep_rot2d``): 16
     micro-rotations, two per register stage (8 stages, each two chained 24-bit adds whose
     add/subtract control is the direction bit), the K2 compensation (``vtm_qr_csd``, two stages:
     carry-save tree, then one 43-bit add), then the output inverse coarse rotation (negation
     when the row's coarse flag is set) and saturation to W, registered. Row beat i is rotated
     with ``im[j][i]`` when j < nt and j <= i < nr, else passed through.
   - Re pass j (``vtm_rep_re_pass``): turn, processor, turn back. The processor serves passes of
     up to MAXM = NR_MAX-1-j annihilated components on rows j .. NR_MAX-1 and takes the mode of
     the record's size (m = nr-1-j, or none when the size has no RE j). MAXM = 3
     (``vtm_rep_rotre``): the 23 stages of the 4D sequence, one micro-rotation per stage (each
     output one four-operand sum: two carry-save levels, one carry-propagate add; the mode
     selects the terms); a Householder 3D or 2D operation runs on the stages that hold the first
     use of each shift (the Householder 3D micro-rotation n and the 2D micro-rotation n both take
     their terms of shift n there; the Householder 3D one adds its terms of shift 2n + 1, a
     constant of the stage), the other stages pass through. MAXM = 2: the 17 Householder 3D stages, 2D on
     stages 0 .. 15. MAXM = 1: the 2D rotation processor above. Compensation per word by K4, K3,
     K2 or unity (words beyond the mode's m + 1 rows), aligned to the largest constant's
     fraction, then saturation to W. Rows 0 .. j-1 travel beside the processor in its tag.
   - z stage (``vtm_rep_zout``): z[i] = sat(rs(w, 5), 16) per row as it arrives; one cycle after
     the last row the vector's z (entries at and above the record's nt set to 0) goes into the
     output buffer.

   Direction bits come with the beat: there is no direction register per set as in the QR
   engine, because the replay has no vectoring. Each processor stage uses the low bits of the
   direction word it receives and passes the rest on shifted down, so every stage reads the
   same bit positions.

Direction store
   One ``vtm_ram_1r1w`` of REC_DEPTH entries per pass, each holding only that pass's fields of
   the record, and one holding nt for the z stage, all written in the cycle a record arrives at
   its entry. Each pass needs its fields at a different time, so each has its own read port; a
   pass reads its entry once per vector, in the cycle before the vector's first beat reaches
   its first stage (the read data register holds for the vector's beats). Per-pass entries
   (NR_MAX = NT_MAX = 4, bits): IM 0 72, IM 1 54, IM 2 36, IM 3 18 (per row: rotate flag, coarse
   flag, 16 direction bits); RE 0 71, RE 1 36, RE 2 18 (mode, direction bits in stage order:
   for a Householder 3D or 2D record on the 4D processor the bits of micro-rotation n are placed
   on the stage that performs it, when the record is written); z stage 3. Per entry a
   generation flop and a written flag (reset to 0) are set with the record.

Input, issue and order
   A y vector is taken into a one-entry input register whenever it is empty or its vector
   leaves (``tb_rep_ready_o`` comes from flops only). The vector enters the pipeline (issue)
   when its entry's written flag is set and the stored generation equals ``hdr.rec_gen``, the
   serializer is free (its last row is leaving) and the output buffer has a free slot. A record
   written in cycle c matches from cycle c + 1, so the first store read of the vector sees it.

Output buffer and back-pressure
   The pipeline never stalls. A vector takes a slot of the output buffer (``vtm_rep_obuf``) at
   issue; its header, ``vec``, ``last`` and ``err`` go into that slot of a metadata RAM, its z
   into the same slot of a z RAM when the pipeline completes it (in issue order). The oldest
   completed slot is read into the RAMs' read registers, which are the output register; the slot
   is freed when the vector is taken. A vector issues only with a free slot, so the pipeline
   never has a result that cannot be stored, and a low ``rep_dist_ready_i`` reaches the input
   through the slot count. Depth: a slot is busy from issue to 3 cycles after the z is written
   (counted, read, taken), 127 cycles, so ceil(127 / 4) = 32 slots keep the input at one vector
   per 4 cycles while ``rep_dist_ready_i`` is high (localparam ``ObufDepth``, derived from the
   stage counts). RAMs: 32 x 126 bits (metadata) and 32 x 128 bits (z).

Latency and throughput (as designed; the same for every size)
   - Interval: one y vector every 4 cycles, sustained, for every NR x NT, while
     ``rep_dist_ready_i`` is high.
   - Issue to ``rep_dist_valid_o``: 126 cycles (``rep_latency()`` + 2): serializer 1; Im passes
     0 .. 3, 11 each; Re pass 0, 32 (turn 4, 4D processor 26, turn back 2); Re pass 1, 26 (4, 20,
     2); Re pass 2, 17 (4, 11, 2); z stage 4; output buffer 2.
   - Input transfer to output transfer: 127 cycles with the record stored, the serializer free
     and ``rep_dist_ready_i`` high.

   ``make run-tb_replay_perf`` (seed 307) measured 4.000 cycles per vector in and out and a
   latency of 127 cycles for 4 x 4 (one group of 200 vectors, and groups interleaved over the
   entries); ``make run-tb_replay_perf_rd4`` (seed 317) the same interval with REC_DEPTH = 4.
   The latency does not shrink for smaller sizes: every vector takes every pass (absent ones as
   pass-through), which keeps the pipeline fixed and the order trivial.

Choices where the contract leaves room
   - ``qr_rep_ready_o`` is constant 1 (the entry scheme leaves nothing to wait for).
   - A vector with ``err`` waits for its record like any other (the engine emits the record of
     an errored ``TILE_H`` tile by the same rule), so its z is computed from known bits.
   - Fixed 4-cycle interval for every size: a vector of NR < 4 still takes four beats.
   - Rows beyond NR_MAX = 4 or Re passes of more than 3 components (next release, NR_MAX = 8:
     split vectorings in the pass table) are rejected at elaboration.

Assertions (``vtm_rot_replay_chk``)
   Handshake stability on the three ports (``vtm_hs_chk``); record and vector entries below
   REC_DEPTH, record sizes legal; ready, valid and the output fields known out of reset (z only
   for a vector without ``err``); the record input never refused; a vector enters the pipeline
   only when a shadow of the store kept from the record port holds its entry's record of its
   generation, and at most one every 4 cycles; every output vector is the oldest accepted input
   vector not yet sent (order, nothing dropped, duplicated or invented); at most 33 vectors
   inside (input register and the buffer's slots).

What was run
   - Lint with ``vtm_rot_replay`` as top: ``verilator --lint-only -Wall lint/verilator.vlt -f
     rtl/vtm.f --top-module vtm_rot_replay`` and slang with the Makefile's ``SLANG_FLAGS``:
     nothing reported. Verible format check of every file of ``rtl/replay`` and of the checker
     and bind files. Yosys elaboration of ``vtm_rot_replay`` as ``make elab`` does it: clean.
   - Unit tests of ``dv/tests/replay`` against ``vtm_model_replay`` (and ``vtm_model_qr``),
     checker bound: ``make run-tb_replay_<test>`` for directed, random, late, gen, stall, reset
     and perf, at REC_DEPTH 8 and (suffix ``_rd4``) 4: all 14 pass.
   - Planted bugs, each in a copy of ``rtl/replay`` run through ``TB_REPLAY_RTL_F``: a vector
     issued without waiting for its record generation (tb_replay_directed and tb_replay_late
     fail on the checker's record-gate assertion); the Householder 3D second shift 2n instead of
     2n + 1 (both tests fail with z mismatches).
   - Not run: synthesis and timing with the layout flow (no ``syn-replay`` target exists); the
     2 ns rule of the stages (two chained adds, or one four-operand sum, per stage) is the
     design's, not a timing result.
