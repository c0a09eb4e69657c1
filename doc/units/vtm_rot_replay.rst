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
``vtm_rep_imdir.sv`` and ``vtm_rep_redir.sv`` (a pass's slice of the direction store),
``vtm_rep_turn_rp.sv`` and ``vtm_rep_turn_pr.sv`` (corner turns), ``vtm_rep_dly.sv`` (beat
delay), ``vtm_rep_zcol.sv`` and ``vtm_rep_zfifo.sv`` (z stage and its row stores),
``vtm_rep_obuf.sv`` (output buffer). Every micro-rotation is the QR engine's
``vtm_qr_mrot`` (``rtl/qr``), the module whose arithmetic the engine's own micro-rotation
stages use; the gain compensation is the engine's shift-add unit ``vtm_qr_csd`` with the
arithmetic helpers of ``vtm_qr_pkg``; the RAMs are ``vtm_ram_1r1w``. Assertions:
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
   (``vtm_rep_zfifo``, a ``vtm_ram_1r1w`` of 32, 16 and 4 entries for rows 0, 1, 2: the 20, 10
   and 3 vectors that can be between the row's end and row 3's, rounded up to a power of two so
   that every pointer value addresses an entry) until row 3 is final; one cycle later the
   vector's z (entries at and above the record's nt set to 0) goes into the output buffer. The
   record's nt is read from its own store slice in the cycle before row 0 is final and waits
   with row 0.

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
   one, or, when that one issued more than ``REP_T_SPAN`` = 110 cycles before and so has left
   every processor, on a grid of its own). The cycle at which a pass's first beat reaches its
   processor is then a fixed offset from issue, and the schedule in ``vtm_rep_pkg`` adds, where
   a pass would land on cycles of the interval its processor's other pass uses, the register
   delay (``vtm_rep_dly``) that moves it onto the free ones: 1 cycle in front of RE 1, 2 in
   front of RE 2, none in front of IM 3, after 1 cycle in front of IM 1, the delay there that
   makes the last pass start soonest (without it the later delays are 2, 2 and 3 cycles and
   the latency 3 cycles longer). A shared processor takes the beat of whichever of its two
   inputs is valid (the grid makes them disjoint; the pipeline checker asserts it) and marks it
   in the beat's tag, by which its result goes on. Offsets from issue of the first beat at each
   processor (``REP_T_*``): IM 0 1, RE 0 15, IM 1 43, RE 1 57, IM 2 84, RE 2 98, IM 3 110.

   For a record whose size has fewer passes, the passes it lacks (and the rows a pass does not
   touch) pass their words through unchanged: the micro-rotation terms are zero and the
   compensation tree takes the unity constant (csd(x, 1) = x exactly), so the words are bit for
   bit what went in and the latency is the same for every size. The rows of a vector are never
   mixed with rows at and above the record's nr.

   - 2D rotation processor (``vtm_rep_rot2d``): 16 micro-rotations, two per register stage (8
     stages, each two chained ``vtm_qr_mrot`` of two lanes: one 24-bit add per word and
     micro-rotation, whose add/subtract control is the direction bit), the K2 compensation
     (``vtm_qr_csd``, two stages: carry-save tree, then one 43-bit add), then, combinational
     from that adder's register, the output inverse coarse rotation (negation when the beat's
     coarse flag is set) and saturation to W, registered by the consumer (a turn, a delay or
     the z stage). 10 cycles from input to result. An IM j row beat i is rotated with
     ``im[j][i]`` when j < nt and j <= i < nr, else passed through; the RE 2 part beats with
     ``re[2]`` (2D) when the size has that pass.
   - Re-pass processor (``vtm_rep_rotre``): the 23 stages of the 4D sequence, one
     ``vtm_qr_mrot`` of four lanes per stage (each output one four-operand sum: two carry-save
     levels, one carry-propagate add; the beat's mode selects the terms in which the kinds
     differ); a Householder 3D or 2D operation runs on the stages that hold the first use of
     each shift, the other stages pass through. Compensation per word by K4, K3, K2 or unity
     (words beyond the mode's m + 1 rows), aligned to the largest constant's fraction, then
     saturation to W, combinational from the compensation's adder register. 25 cycles. RE 0
     uses lanes 0 .. 3 for rows 0 .. 3 (mode 4D, Householder 3D, 2D or none by nr); RE 1 lanes
     0 .. 2 for rows 1 .. 3 (Householder 3D, 2D or none), lane 3 idle and unchanged.

   No processor has vectoring, an input coarse rotation or direction registers: the direction
   bits come with the beat, and each stage passes on only the bits of the stages after it.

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
   macro, so they are flops. Per entry a generation flop and a written flag (reset to 0) are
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
   (counted, read, taken), 124 cycles, so ceil(124 / 4) = 31 slots keep the input at one vector
   per 4 cycles while ``rep_dist_ready_i`` is high. The buffer has 64 slots (localparam
   ``ObufDepth``), the depth of the register-file macro the RAM wrapper maps the two arrays to
   (64 x 126 and 64 x 128 bits: two ``fakeregfile_64x64`` each); with 31 or 32 slots they would
   be arrays of at most 4,096 bits, which the wrapper keeps in flops (before this change 8,128
   flops with two 32-way read multiplexers).

Latency and throughput (as designed; the same for every size)
   - Interval: one y vector every 4 cycles, sustained, for every NR x NT, while
     ``rep_dist_ready_i`` is high.
   - Issue to ``rep_dist_valid_o``: 123 cycles (``REP_LATENCY`` + 2): the z of a vector is
     written 121 cycles after its issue (row 3 final at 120), then counted and read.
   - Input transfer to output transfer: 124 cycles with the record stored, the serializer free,
     no vector inside (or the input on the grid) and ``rep_dist_ready_i`` high; up to 3 cycles
     more for a vector that waits for the grid of the vectors inside.

   ``make run-tb_replay_perf`` (seed 307) measured 4.000 cycles per vector in and out for every
   size 1 x 1 .. 4 x 4 (one group of 200 vectors, and groups interleaved over the entries), and
   an input-to-output latency of 124 cycles for one group (127 before this design), 127 in the
   interleaved streams (a vector whose record arrives later waits for the grid of the vectors
   inside); ``make run-tb_replay_perf_rd4`` (seed 317) the same interval with REC_DEPTH = 4.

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
   UNIT=vtm_rot_replay``, efd8cb0). This design: 139,033 cells and 4 register-file macros (the
   output buffer) after synthesis, 139,447 after the floorplan, WC setup +425.0 ps (inside the
   Re-pass processor R's micro-rotation chain, logic depth 31), BC hold -1.9 ps into a macro's
   write-data pin before the clock tree (``make syn-unit UNIT=vtm_rot_replay``, 1 h 3 min,
   0.97 GB). The target is missed by about 19,000 cells. A hierarchical run with cells per part
   was not made.

   Register bits at elaboration (Yosys ``read_slang``, ``proc``, ``stat -width``, no synthesis;
   "arrays" are the RAM wrappers' arrays, kept in flops up to 4,096 bits per array):

   ==========================================  ===========  ===========  ====================
   Part                                        flops        array bits   before (flops, array)
   ==========================================  ===========  ===========  ====================
   Re-pass processor R (RE 0 and RE 1)         4,362        0            RE 0 5,046; RE 1 3,261
   2D processors A, B, C (IM 0 .. 3, RE 2)     3 x 800      0            IM 0 .. 3 927, 909,
                                                                         891, 873; RE 2 1,807
   corner turns and delays                     1,424        0            (in the passes)
   direction store slices                      317          2,536        (in the passes) 2,464
   z stage and its row stores                  134          1,784        128, 24
   output buffer                               254          16,256       254, 8,128
                                                            (4 macros)
   serializer                                  178          0            177
   total                                       9,069        20,576       14,276, 10,592
   ==========================================  ===========  ===========  ====================

What was run
   - Lint: ``make lint-verilator-vtm_rot_replay lint-slang-vtm_rot_replay``: nothing reported;
     Verible format check of every file of ``rtl/replay`` and of the checker and bind files:
     clean; ``make elab-vtm_rot_replay``: clean.
   - Unit tests of ``dv/tests/replay`` against ``vtm_model_replay`` (and ``vtm_model_qr``), both
     checkers bound: ``make run-tb_replay_<test>`` for directed, random, late, gen, stall, reset
     and perf, at REC_DEPTH 8 and (suffix ``_rd4``) 4: all 14 pass. ``make run-model_qr``
     passes. Lint of the tops that hold the replay (``make lint-verilator-vtm_top_macro
     lint-slang-vtm_top_macro`` and the same for ``vtm_top_testchip``, and ``vtm_dbg``, which
     sizes a count by ``rep_latency()``): nothing reported.
   - Top level, on the test-chip configuration's build of a ``git archive`` copy of the commit
     (the binary run with each make target's arguments and seed): top_e2e_4x4_qam64,
     top_replay_random, top_replay_store_full, top_replay_abort, top_replay_rd_err,
     top_random_jobs, top_backpressure, top_reset_traffic, top_rand_init and top_errors pass.
     The macro-cell configuration's build did not get a build slot in time (not run).
   - Planted bugs, each in a copy of ``rtl`` in the build folder run through
     ``TB_REPLAY_RTL_F``: the Re-pass processor's compensation giving the mode's constant only
     to lanes below m instead of up to m (``make run-tb_replay_random`` fails with z
     mismatches); the issue grid of 2 cycles instead of 4 (``make run-tb_replay_random`` fails
     on the pipeline checker's grid assertion: a vector issued 10 cycles after the previous
     one).
