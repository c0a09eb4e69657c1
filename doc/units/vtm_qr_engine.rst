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
     direction record per H, to the rotation replay.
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
   one carry-propagate add), 23 and 17 stages, 26 and 20 in all. The micro-rotation adders take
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
   ``qr_rep_ready_i`` if the new tile needs one (``spec/qr``, "Emission"), and not while five
   tiles are inside the engine (enough for the 40-cycle interval at the 4 x 4 latency; with more,
   tiles of a back-to-back stream would only queue inside and their latency grow past 200
   cycles); S1 also needs a free S2 slot. Until the rotation replay exists, ``vtm_top`` ties ``qr_rep_ready_i`` high; the job
   manager rejects G above Y_PER_TILE, so every tile has ``group_last`` = 1 and no record is sent.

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
   - Admission limit of five tiles (global controller): not in ``spec/qr``; without it a
     back-to-back stream of 4 x 4 tiles queues inside the engine and the latency of a tile in
     the stream passes 200 cycles.
   - Processor depth: the results of each processor are written into the register bank straight
     from its last register stage (no separate output register), one cycle less per pass than
     the reference microarchitecture's count; the bits are unchanged.

What was run
   ``verilator --lint-only -Wall`` and slang (Makefile flags) with ``vtm_qr_engine`` as top,
   clean; Yosys elaboration as ``make elab`` does it, clean; Verible format check on every file.
   A throwaway harness (not in the project) fed random tiles of every NR x NT, 1 to 4 y
   vectors, all four constellations, entries within +-2, full range and a few LSBs, zero columns,
   identical columns and all-zero H, with random input gaps and random ``qr_dist_ready_i`` and
   ``qr_rep_ready_i``, and compared R, z, the vector fields and every direction record bit for bit
   with ``vtm_model_qr`` over DPI, with both checkers and the common cells' checkers bound: 1,000
   tiles, no mismatch, no assertion. The same harness measured, in cycles of the core clock,
   from the first element taken to the first vector valid, one tile alone (input every cycle,
   outputs always ready):

   ====  =====  =======  =======  =======
   NR    NT=1   NT=2     NT=3     NT=4
   ====  =====  =======  =======  =======
   1     23/28
   2     36/45  51/61
   3     50/67  75/89    92/106
   4     56/73  112/132  137/155  155/173
   ====  =====  =======  =======  =======

   (one y vector / four y vectors). A 4 x 4 tile with four y offered every 40 cycles for 300
   tiles: taken every 40 cycles without stalling the input, latency 173 to 193 (the tiles share
   the processors, so a tile can wait for the one ahead of it). Offered back to back for 300
   tiles: one tile taken every 38 cycles, latency 173 to 198. These are measurements of a throwaway harness; the
   project's performance test (``dv/tests/qr``) is written by another author.
