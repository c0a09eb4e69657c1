vtm_qr_engine (QR engine)
=========================

RTL folder: ``rtl/qr``. This page gives the unit's contract.

Function
   QR decomposition of one NR x NT H by CORDIC Givens rotations, with the tile's y vectors rotated
   alongside so that z = Q^H y comes out without forming Q (the thesis, sections 5.4 to 5.6). The
   algorithm, number formats, rounding and saturation are in ``spec/qr``.

Interfaces (names fixed)
   - ``tb_qr_valid_i``, ``tb_qr_ready_o``, ``tb_qr_data_i`` (``vtm_qr_in_t``).
   - ``qr_dist_valid_o``, ``qr_dist_ready_i``, ``qr_dist_data_o`` (``vtm_qr_vec_t``): one z vector
     per transfer, R repeated.
   - ``qr_rep_valid_o``, ``qr_rep_ready_i``, ``qr_rep_rec_o`` (``vtm_qr_pkg::vtm_dirrec_t``): one
     direction record per H, to the rotation replay; ``qr_rep_hdr_o`` (``vtm_tile_hdr_t``), valid
     with it: the header of the TILE_H tile the record belongs to (the output stage's held
     header, so the replay stores the record at entry ``hdr.rec`` with generation
     ``hdr.rec_gen``).
   - Parameter MOD_MAX.

Contract
   - One H and up to four y vectors accepted every 40 cycles; H-in to R-out latency within 200
     cycles; fewer passes for smaller NT.
   - Output R upper triangular with a real non-negative diagonal, multiplied by the constellation
     normalisation constant; z not scaled; both Q5.10.
   - Tiles leave in the order they entered; ``hdr`` and ``err`` travel with the vectors.
   - Bit-exact with the reference model for every legal input, including zero and
     rank-deficient columns.

Microarchitecture
-----------------

Files: ``rtl/qr/`` (file list ``rtl/qr/qr.f``). ``vtm_qr_pkg.sv`` (direction record
``vtm_dirrec_t`` exactly as ``spec/qr`` fixes it, number formats, shift sequences, the
canonical-signed-digit constants, the pass table ``QR_PASS_STAGE`` per (NR, NT), all typed in by
hand from ``spec/qr``, and the structs between the stages), ``vtm_qr_engine.sv`` (top),
``vtm_qr_global_ctrl.sv``, ``vtm_qr_in_stage.sv`` (input controller and S1),
``vtm_qr_stage.sv`` (one compute stage: S2, S3, S4), ``vtm_qr_seq.sv`` (operation sequencer of
one slot), ``vtm_qr_bank.sv`` (register bank), ``vtm_qr_proc2d.sv``, ``vtm_qr_proc4d.sv``,
``vtm_qr_proc3d.sv`` (processors), ``vtm_qr_ms2d.sv``, ``vtm_qr_ms4d.sv``, ``vtm_qr_ms3d.sv``
(micro-rotation register stages), ``vtm_qr_csd.sv`` (shift-add constant multiplication),
``vtm_qr_out_stage.sv`` (output controller). Assertions: ``dv/checkers/vtm_qr_engine_chk.sv``
(engine ports) and ``dv/checkers/vtm_qr_engine_stage_chk.sv`` (every compute stage).

Structure (the thesis, section 5.5)
   Input controller with S1 (2D processor) -> S2 (4D/2D configurable processor) -> S3
   (Householder 3D processor) -> S4 (2D processor) -> output controller; a global controller
   admits tiles. Each compute stage has a register bank, an operand multiplexer bank, a stage
   controller and its processor. Pass p of a tile is IM (p/2) for even p and RE (p/2) for odd
   p; ``QR_PASS_STAGE`` gives its stage, as in the table of ``spec/qr`` (IM 0 in S1, RE 0 of
   NR = 4 and IM 1 of NR = 4 in S2, every Householder 3D pass in S3, everything else in S4). A
   stage with no pass for a tile's size only passes the tile on, so a smaller NT takes fewer
   passes and less latency.

Register bank (``vtm_qr_bank``)
   Per tile slot: the working matrix in W words (Q6.15), H column c in bank column c, y vector
   v in bank column NT_MAX + v, rows 0 .. NR_MAX-1; a tag per real word; the tile's header, error
   flag and direction record. The tag is the number of passes applied to the word, so an
   operation of pass p may read a word whose tag is p, and its result is tagged p + 1. Every
   pass reads only words the previous pass wrote (the regions of the passes are nested, and each
   word is written once per pass), so the tags are the whole dependency check: no pending bits,
   no counters per word. Slots: S2 4, S3 2, S4 2, output 1 (S2 holds a tile from its first
   element, through S1, its own two passes and the drain of its 27-cycle processor).

Stage controller (``vtm_qr_stage``, ``vtm_qr_seq``)
   One sequencer per slot walks the stage's passes for its tile in order: IM j issues the
   vectorings of rows j .. NR-1 (column j), then for each later H column and each y column the
   rotations of those rows; RE j issues the vectoring of the real parts of column j, then for
   each later column the rotation of the real parts and of the imaginary parts. An operation
   issues when all the words it reads carry its pass's tag; the oldest tile goes first, one
   operation per cycle. Issue order is what makes the implicit angle transfer safe: a rotation
   issues after its vectoring, so in the in-order pipeline it reaches every micro-rotation
   stage after the vectoring has left it; direction registers are kept per (slot, set), set =
   row for IM passes and one set for the RE pass.

   Hand-over: a tile moves to the next stage (whole-slot copy, one cycle) in arrival order as
   soon as its stage has issued all its operations, the previous stage has finished writing it
   and the next stage offers a free slot. Results still in this stage's processor are then
   forwarded into the next stage's slot (tagged as usual), and the next stage is sent a done
   pulse with the last one; it does not hand the tile on before that pulse. So a stage starts a
   tile while the previous stage's last results are still arriving, and the tags order the
   reads. A forwarded write and a write-back of the stage's own processor never hit the same word
   (the checker asserts it).

   Operand multiplexer bank: one column of one slot is read; an IM operation takes (Re, Im) of
   its row, an RE operation one part of rows row .. row + lanes - 1. Write-back: the result
   column goes to the bank, or, for a handed-over tile, to the next stage.

Processors (``vtm_qr_proc2d``, ``vtm_qr_proc4d``, ``vtm_qr_proc3d``)
   One operation per cycle, no stall. Register stages: input (W to C, input coarse rotation of
   an IM vectoring: negate both operands when x < 0), the micro-rotations, two for the
   gain-compensation shift-add (``vtm_qr_csd``: stage A a carry-save tree of the digit terms
   and the rounding constant, four full-adder levels; stage B one carry-propagate add of 43
   bits); then the output inverse coarse rotation of an IM rotation and the saturation to W feed
   the register bank directly (its words are the output register). 2D (S1, S4): two
   micro-rotations per register stage, 8 stages, 11 in all. 4D/2D (S2) and Householder 3D (S3):
   one micro-rotation per register stage (each output a four-operand sum: two carry-save levels,
   one carry-propagate add), 23 and 17 stages, 27 and 20 in all: the 4D/2D processor has an
   operand register in front of its input stage, because S2's four-slot operand multiplexers
   and issue arbitration leave no time for the coarse rotation's negation in the same cycle
   (see "Timing"). The micro-rotation adders take
   the round-half-up bit of each shifted term as a carry-in (the carry-save levels' free bit 0 and
   the final adder's carry-in), so rounding costs no adder. In 2D mode the 4D/2D processor runs
   the 2D operation on lanes 1 and 2 with the other terms forced to zero and the stages
   n = 2, 6, 10, 14, 18, 21, 22 passing through; its compensation tree takes K2 or K4 per
   operation. Direction bits travel with a vectoring to the bank, which writes them into the
   tile's record field. No angle datapath, no arctangent table.

Input controller and S1 (``vtm_qr_in_stage``)
   Each element of the input schedule is one IM 0 operation as it arrives: H[i][0] the vectoring
   of row i, the rest of the row its rotations. The first element claims an S2 slot (cleared,
   with the header, error flag and sizes of the tile); results go straight into it, tagged 1.

Output controller (``vtm_qr_out_stage``)
   One-slot bank fed by S4. It converts the tile as its words become final, which the tags tell
   (row i is final at tag min(2i + 2, number of passes): the last pass touching row i is RE i,
   or the tile's last pass), in this order: R rows 0 .. 3, one per cycle through eight shift-add
   units (the normalisation constants up to MOD_MAX, aligned to 2^-20, one tree per lane with
   the digits chosen by the tile's constellation, result two cycles later), then z vector by
   vector (rs(w, 5) and saturation to Q5.10). Entries outside the tile's NT x NT, below the
   diagonal, the diagonal's imaginary part and z at and above NT are 0. R is converted while the
   tile's last y rotations are still in S4's processor; once R and every z are converted the
   vectors leave on consecutive cycles while ``qr_dist_ready_i`` is high (``spec/qr``). The
   direction record of a ``TILE_H`` tile with ``group_last`` = 0 is offered once R is
   converted (the tile's last vectoring has then been written). The slot is free when every
   vector and the record have been taken and S4 has signalled its last result.

Global controller (``vtm_qr_global_ctrl``)
   Admission at a tile's first element: not while a direction record waits for
   ``qr_rep_ready_i`` if the new tile needs one (``spec/qr``, "Emission"); not while five tiles
   are between their first element taken and their first vector taken; and not earlier than
   39 cycles after the first element of a full-size tile (NR = NT = 4, four y vectors). The
   engine's own period for back-to-back full-size tiles is a little below 40 cycles (38.2
   before the S2 operand register): without these limits such a stream only queues inside and
   the latency of its tiles passes 200 cycles.
   Counting a tile only until its first vector (not until its slot is freed) keeps the five
   tiles within the 200 cycles that a stream offered every 40 cycles needs, so such a stream is
   never held. S1 also needs a free S2 slot.

Direction record
   Each tile's record (``vtm_dirrec_t``, layout in ``spec/qr``, "Direction record") lives in
   its slot's metadata and moves with the tile from stage to stage. The claim of the S2 slot
   clears it and sets ``nr`` and ``nt``. Every vectoring carries its direction bits down the
   processor beside its operands (each micro-rotation register stage sets the bits of its own
   micro-rotations) and its write-back sets one field: IM j row i takes {coarse, dir[15:0]};
   RE j takes dir[n][b] for the pass's processor (4D: n < 23, b < 3; Householder 3D: n < 17,
   b < 2; 2D: n < 16, b = 0), the rest of the field zero. Fields of passes a size does not have
   are never written and stay zero, as ``spec/qr`` requires. A forwarded vectoring (a result
   that leaves a processor after its tile has moved on) sets the field in the next stage's
   slot. The record is offered when R is converted (see "Choices" below).

Flow control and stalls
   - The processors never stall: every operation issued leaves its pipeline a fixed number of
     cycles later and is written into a register bank (its own stage's, or the next stage's if
     the tile has moved on).
   - Inside a tile ``tb_qr_ready_o`` is high in every cycle: S1 needs no slot beyond the one
     claimed. At a tile's first element it is high only when S2 offers a free slot and the
     global controller admits the tile (fewer than five tiles before their first vector, 39
     cycles since the last full-size tile's first element, no direction record waiting on
     ``qr_rep_ready_i`` if the new tile needs one). ``tb_qr_ready_o`` is a few gates from
     ``qr_rep_ready_i``, the header of the offered element and the slot state (the only
     combinational port-to-port path).
   - Back-pressure moves by whole tiles: a stage hands a tile on only into a free slot of the
     next stage; while ``qr_dist_ready_i`` is low the output slot stays full, S4 keeps its
     tiles, and so on back to S2, which then offers no slot to a new first element.
   - ``qr_dist_data_o`` and ``qr_rep_rec_o`` hold while valid and not ready (registers that
     change only on a transfer); the vectors of a tile leave on consecutive cycles while
     ``qr_dist_ready_i`` is high.

Latency and interval (make run-tb_qr_perf)
   Latency of one tile into an idle engine, outputs always ready, in core clock cycles from the
   first element taken to the first vector valid (one y vector / four y vectors), as
   ``make run-tb_qr_perf`` (seed 205) printed it:

   ====  =====  =======  =======  =======
   NR    NT=1   NT=2     NT=3     NT=4
   ====  =====  =======  =======  =======
   1     23/28
   2     36/45  51/61
   3     50/67  75/89    92/106
   4     57/74  114/134  139/157  157/175
   ====  =====  =======  =======  =======

   Smaller NT has fewer passes (2 NT - 1 for NR = NT, 2 NT for NR > NT) and so less latency;
   a stage with no pass for the size only hands the tile on.

   Streams, same run (outputs always ready, every result compared bit for bit with the
   reference model): 300 full-size tiles (4 x 4, four y) offered on a 40-cycle grid, with and
   without direction records: every first element taken in its grid cycle, latency at most 196.
   300 full-size tiles offered back to back: mean interval 39.33 cycles (largest 41), latency
   at most 196. Every smaller size back to back (40 tiles, one and four y): mean interval 8.0 to
   35.4 cycles, latency in the stream at most 186 (4 x 3, four y). The targets (40 cycles, 200
   cycles) are met with 4 cycles of latency margin; the margin is small, and a schedule change
   of a few cycles per pass would use it up.

Timing (make syn-qr)
   ``make syn-qr`` (synthesis with the layout flow, platform asap7, hierarchical, then timing
   of the synthesized netlist at both corners with ideal clocks, data pins only, 2.000 ns core
   clock, ports budgeted 30% of the period outside the engine, ``syn/qr/constraint.sdc``) was
   run twice.

   - First run, on the RTL before the admission change and the S2 operand register above:
     388,160 cells; slow corner (WC) setup -29.4 ps, from S2's sequencer (``pass_q``) through
     the tag check, the issue arbitration, the operand multiplexers and the coarse rotation's
     negation to the 4D/2D processor's input register (logic depth 42). The S2 operand register
     cuts that path.
   - Second run, on the RTL as it stands: 389,903 standard cells, no macros (every register
     bank word is a flop); WC setup +275.6 ps, worst path from S4's sequencer (``pass_q``) to
     its 2D processor's input register ``p0_y_q`` (logic depth 36); WC hold +70.2 ps; fast
     corner (BC) setup +722.0 ps (``tb_qr_data_i`` to ``tb_qr_ready_o``), BC hold +32.4 ps.
     Every path meets 2 ns at both corners before placement (ideal clocks, no wire parasitics).

Zero and rank-deficient columns
   Nothing divides; every operation is the same arithmetic for every input, so a zero or
   dependent column gives the result ``spec/qr`` defines, with no X and no overflow (the C word
   bounds of ``spec/qr`` hold; the W saturation after each operation never acts).

Choices where ``spec/qr`` leaves room
   - Record timing: "each no later than the tile's last output vector" is read as offered no
     later than the first vector: the record is valid from the cycle R is converted, the same
     cycle the first vector can be valid. Vectors may leave while the record waits ("the engine
     may continue the tile"); the output slot, and with it the tile, is freed only when both are
     taken.
   - Admission limits (global controller: five tiles, 39-cycle spacing of full-size tiles): not
     in ``spec/qr``; they hold the latency of every tile of a back-to-back stream to the
     single-stream figure instead of letting the tiles queue inside the engine.
   - Processor depth: the results of each processor are written into the register bank straight
     from its last register stage (no separate output register), so the 2D and Householder 3D
     processors are one cycle shorter than the reference microarchitecture's count (11 and 20);
     the 4D/2D processor spends that cycle on its operand register instead (27, as the
     reference). The bits are unchanged.

What was run
   - Lint, with ``vtm_qr_engine`` and ``vtm_tile_buf`` as tops: ``verilator --lint-only -Wall
     lint/verilator.vlt -f rtl/vtm.f --top-module <top>`` and slang with the Makefile's
     ``SLANG_FLAGS`` (nothing reported in ``rtl/qr``; slang run the same way with every other
     lint top also reports nothing there); Verible format check of every file of ``rtl/qr``
     and the checkers; Yosys elaboration as ``make elab`` does it, for both tops: clean.
   - Unit tests (``dv/tests/qr``, ``make run-<test>``): tb_qr_directed, tb_qr_random,
     tb_qr_stall, tb_qr_corner, tb_qr_reset, tb_qr_perf and tb_qr_mod64 (MOD_MAX = 64-QAM)
     pass (R, z, the vector fields and every direction record bit for bit with
     ``vtm_model_qr``, both checkers bound); the five tile-buffer tests (``dv/tests/tilebuf``)
     pass.
   - ``make syn-qr``: see "Timing" above.
