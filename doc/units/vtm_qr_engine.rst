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
one slot), ``vtm_qr_bank.sv`` (the register bank the stages share), ``vtm_qr_bank_rd.sv`` (its
read ports, one per bank slot), ``vtm_qr_proc2d.sv``, ``vtm_qr_proc4d.sv``,
``vtm_qr_proc3d.sv`` (processors), ``vtm_qr_ms2d.sv``, ``vtm_qr_ms4d.sv``, ``vtm_qr_ms3d.sv``
(micro-rotation register stages), ``vtm_qr_mrot.sv`` (one micro-rotation, rotation or
vectoring: the micro-stage of the 2D and 4D/2D stages and of the rotation replay's processors),
``vtm_qr_add.sv`` (Brent-Kung adder, the replay's ``ADD_BK`` form of ``vtm_qr_mrot`` and
``vtm_qr_csd``),
``vtm_qr_mrot3s.sv`` (one Householder 3D micro-rotation with one of two shifts: the folded
Householder 3D stages), ``vtm_qr_csd.sv``
(shift-add constant multiplication),
``vtm_qr_out_stage.sv`` (output controller). Assertions: ``dv/checkers/vtm_qr_engine_chk.sv``
(engine ports), ``dv/checkers/vtm_qr_engine_stage_chk.sv`` (every compute stage),
``dv/checkers/vtm_qr_engine_bank_chk.sv`` (the register bank),
``dv/checkers/vtm_qr_engine_ready_chk.sv`` (the read ports: one active requester per bank
slot) and ``dv/checkers/vtm_qr_engine_proc3d_chk.sv`` (the folded Householder 3D processor:
no issue while it is not ready, no collision of a new and a returning operation, every
operation leaves once).

Structure (the thesis, section 5.5)
   Input controller with S1 (2D processor) -> S2 (4D/2D configurable processor) -> S3
   (Householder 3D processor) -> S4 (2D processor) -> output controller; a global controller
   admits tiles. The register bank is one bank shared by the stages (the thesis draws a bank per
   stage): a tile keeps one bank slot from its first element until the output controller has
   converted it, and the stages pass each other the slot's index, never its contents. Each
   compute stage has an operand multiplexer bank, a stage controller and its processor; the
   stages read the bank through one read port per bank slot (``vtm_qr_bank_rd``). Pass p of a tile is IM (p/2) for even p and RE (p/2) for odd
   p; ``QR_PASS_STAGE`` gives its stage, as in the table of ``spec/qr`` (IM 0 in S1, RE 0 of
   NR = 4 and IM 1 of NR = 4 in S2, every Householder 3D pass in S3, everything else in S4). A
   stage with no pass for a tile's size only passes the tile on, so a smaller NT takes fewer
   passes and less latency.

Register bank (``vtm_qr_bank``)
   Five tile slots (``QR_BANK_SLOTS``). Per slot: the working matrix in W words (Q6.15), H
   column c in bank column c, y vector v in bank column NT_MAX + v, rows 0 .. NR_MAX-1; a tag of
   3 bits per real word; the tile's header, error flag and direction record (only the record
   bits some size can set have flops: ``qr_rec_mask``, see "Direction record"). The input
   controller claims the lowest free slot with a tile's first element (tags cleared, header,
   error flag, sizes, record cleared); the output controller releases it as soon as it has
   converted the tile and S4 has written its last result (it holds what it still sends:
   header, error flag, record, R and z). Writes: in each
   cycle one column from each of the four processors (S1 .. S4), in place, wherever the tile is
   in the pipeline; two processors never write the same word in one cycle (the bank checker
   asserts it), so a word's input is a one-hot select of four writers. A record field is wired
   only to the processors of the stages that run its pass for some size (``QR_PASS_STAGE``):
   IM 0 only from S1, IM 2, RE 2 and IM 3 only from S4. The tag is the number of passes applied to the word, so an
   operation of pass p may read a word whose tag is p, and its result is tagged p + 1. Every
   pass reads only words the previous pass wrote (the regions of the passes are nested, and each
   word is written once per pass), so the tags are the whole dependency check: no pending bits,
   no counters per word. Five slots: at most five tiles are between their first element and
   their first vector (global controller), and a tile's first vector needs its conversion, so
   a tile holds its slot beyond that count only when its first vector left while S4 was still
   writing rows at and below NT (NR > NT, a few cycles); the input controller then waits for a
   free slot.

Bank read ports (``vtm_qr_bank_rd``)
   One per bank slot. The requesters are the eight stage slots of S2, S3 and S4 and the output
   controller; each presents the operation it would issue next (for the output controller: the
   column it converts next) and its tile's bank slot, one-hot, from a register of its own: the
   requester's binary slot index also drives its operand or column selects (hundreds of loads),
   and synthesis, which maps each module on its own, had put a chain of buffers on that index
   in front of the read ports (see "Timing"). At most one requester is active per bank
   slot (a tile issues in one stage at a time; the next stage's slot becomes active in the cycle
   the previous one hands the tile over; the output controller's tile has left S4), which the
   checker asserts, so each port selects that requester's operation with a one-hot AND-OR, reads
   the one column it names, and compares the column's word tags with the operation's pass. A
   stage takes, for the slot it issues, the column of that slot's port (a select of five, after
   its issue arbitration) and the readiness answer; the output controller takes the column and
   its tags and checks finality itself. Before, every stage slot read the tags of any column of
   any bank slot, and every stage and the output controller read any column of any slot.

Stage controller (``vtm_qr_stage``, ``vtm_qr_seq``)
   Stage slots (S2 4, S3 2, S4 2) each hold the bank slot index of one tile and its sequencer;
   S2 takes a tile at its first element and keeps it through S1, its own two passes and the
   drain of its 26-cycle processor. One sequencer per slot walks the stage's passes for its tile in order: IM j issues the
   vectorings of rows j .. NR-1 (column j), then for each later H column and each y column the
   rotations of those rows; RE j issues the vectoring of the real parts of column j, then for
   each later column the rotation of the real parts and of the imaginary parts. An operation
   issues when all the words it reads carry its pass's tag (checked by its bank slot's read
   port); the oldest tile goes first, one operation per cycle (S3: when its folded processor is
   ready, at most nine in any eighteen cycles). Issue order is what makes the
   implicit angle transfer safe: a rotation issues after its vectoring, so in the in-order
   pipeline it reaches every micro-rotation stage after the vectoring has left it; direction
   registers are kept per (slot, set), set = row for IM passes and one set for the RE pass,
   which shares index 0 with IM row 0 (IM 0 runs only in S1, which has no RE pass; the engine
   checks this at elaboration). Sizes of the direction registers per micro-rotation stage: 2D
   (S4) two bits per (slot, set); 4D/2D (S2) three bits per slot for the RE pass and one bit per
   (slot, row) for the IM passes, none in the stages that 2D mode passes through; Householder 3D
   (S3, RE passes only) two bits per slot; S1 one register per stage (below).

   Hand-over: a tile moves to the next stage (its bank slot index and header, one cycle) in
   arrival order as soon as its stage has issued all its operations, the previous stage has
   finished writing it and the next stage offers a free stage slot. Results still in this
   stage's processor are then written into the same bank slot (tagged as usual): the stage
   slot keeps the index until its last result is written, and the next stage is sent a done
   pulse with it; it does not hand the tile on before that pulse, and the output controller
   does not release the bank slot before S4's. So a stage starts a tile while the previous
   stage's last results are still arriving, and the tags order the reads.

   Operand multiplexer bank: the column presented by the read port of the issuing tile's bank
   slot (the column of the issuing operation); an IM operation takes (Re, Im) of its row, an RE
   operation one part of rows row .. row + lanes - 1. Write-back: the result column goes to the
   tile's bank slot. The next stage is loaded with the bank slot index and the tile's sizes.

Processors (``vtm_qr_proc2d``, ``vtm_qr_proc4d``, ``vtm_qr_proc3d``)
   No stall. Register stages: input (W to C, input coarse rotation of an IM vectoring: negate
   both operands when x < 0), the micro-rotations, and one for the gain-compensation shift-add
   (``vtm_qr_csd`` with ``LAT`` = 1: a carry-save tree of the digit terms and one constant
   operand, four full-adder levels, the carry out of the low bits and one carry-propagate add
   of the upper 24 bits); then the output inverse coarse rotation of an IM rotation and the
   saturation to W feed the register bank directly (its words are the output register). 2D
   (S1, S4), one operation per cycle: two micro-rotations per register stage, 8 stages, 10 in
   all; in S4 an operand register in front of the input stage makes 11 (``OPERAND_REG``: added
   when ``make synth`` timed S4's issue path, read port, operand multiplexers and the input
   negation in one cycle, at -206.7 ps before placement; S1's operands come from its input
   register). 4D/2D (S2), one operation per cycle: one micro-rotation per register stage (each
   output a four-operand sum: two carry-save levels, one carry-propagate add), 23 stages, 26 in
   all, with an operand register in front of its input stage, because S2's four-slot operand
   multiplexers and issue arbitration left no time for the coarse rotation's negation in the
   same cycle when each stage read any column of any bank slot (see "Timing"; with the read
   ports the select after the arbitration is one of five columns, and the register was kept).
   Householder 3D (S3), folded: its 17 micro-rotations go through the same 9 register stages
   of one twice (micro-rotations 0 .. 8, then 9 .. 16; the last stage passes the second pass
   through), each term's shift chosen by the pass (``vtm_qr_mrot3s``); an operation leaving the
   ninth stage after its first pass re-enters the first in place of a new one, so an issue in
   cycle t blocks the issue in cycle t + 9 (the processor's ``in_ready_o``, which the stage's
   issue obeys): at most nine operations in eighteen cycles, every one 20 cycles from issue to
   result, in order. S3 runs 13 operations per 40 cycles (RE 1 of 4 x 4 with four y), 26
   cycles at that rate. The direction registers are kept per (slot, pass, micro-rotation).
   The micro-rotation adders take the round-half-up bit of each shifted term as a carry-in
   (the carry-save levels' free bit 0 and the final adder's carry-in), so rounding costs no
   adder. Before this round every processor had two compensation stages (2D: 11, 12 with the
   operand register; 4D/2D 27) and the Householder 3D processor was not folded (17 stages, 20
   in all).

   Two four-operand micro-rotations chained per register stage (4D/2D in 12 stages,
   Householder 3D in 9, or folded in 5) were tried and do not meet 2 ns: ``make syn-unit
   UNIT=vtm_qr_proc4d`` (flat) on that RTL reported WC setup -271.7 ps after synthesis at the
   micro-rotation stages' registers (375 failing endpoints), still -215.7 ps after 370 rounds
   of the floorplan's timing repair, when it was stopped; the 2D stages chain two
   two-operand micro-rotations and meet it. So both stay at one per stage.

   Gain compensation (``vtm_qr_csd``): each digit's term is the input word with its sign bit
   inverted (x + 2^(w-1), or ~x + 2^(w-1) for a negative digit: an unsigned value, so no bit
   above it) at its shift, and one constant operand holds the round-half-up bit, the +1 and
   the low ones of each negative digit's ~(x << s) and minus the sum of the offsets, all modulo
   2^43; the low SHIFT bits of the carry-save pair are added for their carry only. Before, each
   term was sign-extended across the 43-bit accumulator (the carry-save tree summed up to 19
   copies of each sign bit) and the two 43-bit vectors were registered. The result is the
   ``csd`` of ``spec/qr`` for every input: ``make run-tb_qr_csd`` compares every input code of
   every configuration the engine and the replay use (K2, K3, K4 / K2 in one stage; the
   replay's K2 / unity on 23 bits, unity / K2 / K3 / K4 on 24 and K2 alone on 23, one stage on
   an accumulator of IN_W + P bits with the Brent-Kung adder, ``ACC_W`` and ``ADD_BK``; the R
   normalisation by the four constellation constants in two) with the formula, 2^23 to 2^26
   codes each. The output controller keeps ``LAT`` = 2.

   Micro-rotation stages (``vtm_qr_ms2d``, ``vtm_qr_ms3d``, ``vtm_qr_ms4d``): each holds the
   stage's direction registers and takes the micro-rotation from ``vtm_qr_mrot``, one
   micro-rotation of shift i: 2D on two lanes, Householder 3D on three, 4D on four, the kinds a
   stage builds chosen by parameters (``HAS_*``) and, where it runs two (the 4D/2D stage), by an
   operation input. With ``VEC`` it also makes the vectoring decision (the directions are the
   signs of the operands the micro-rotation turns when the operation is a vectoring, else the
   stored bits it is given) and gives out the bits it used, which the stage stores; without it
   it is a rotation only (no sign logic), as in the rotation replay. The kinds that can arrive
   (``IN_*``, ``IN_NONE`` for no kind) and which lanes matter (``LIVE`` = 0: a lane an
   operation does not rotate holds; ``LIVE`` = 1: lane k is don't-care in a kind of fewer than
   k + 1 operands) decide per term whether it is built ungated, gated by the enables of the
   kinds that use it, or selected between two kinds' terms. Parameters ``CW`` (word width) and
   ``ADD_BK`` (Brent-Kung adder ``vtm_qr_add`` in place of the inferred one) serve the replay;
   the engine uses 24-bit words and inferred adders. ``vtm_qr_ms2d`` chains two of them, the
   second direction of a vectoring taken from the first one's result; ``vtm_qr_ms3d`` and
   ``vtm_qr_ms4d`` can chain two the same way (parameter ``COUNT``) but are used with one (see
   above). ``vtm_qr_ms3d`` takes the Householder 3D arithmetic from ``vtm_qr_mrot3s`` (the same
   terms and sums as ``vtm_qr_mrot``'s Householder 3D form, each term's shifted word and
   rounding bit selected between the pass's two shifts), so the replay's Householder 3D words
   match the engine's by the tests, not by a shared module. The rotation replay's processors
   use ``vtm_qr_mrot`` for every micro-rotation and ``vtm_qr_csd`` for the compensation, so
   the replay's words are the engine's y path's by construction. The 4D/2D stage leaves lanes 3
   and 4 of an IM operation don't-care (``LIVE``, with only 2D and 4D arriving: their 4D terms
   are not gated, and a 2D vectoring's bits 1 and 2 are the signs of those lanes, never
   stored), since the processor takes lanes 1 and 2 of an IM result only. Moving the vectoring
   decision and the replay's forms into one module changed no arithmetic (same terms, same
   adders in the engine): every QR unit test passes bit for
   bit (see "What was run"). In 2D mode the 4D/2D processor runs
   the 2D operation on lanes 1 and 2 with the other terms forced to zero and the stages
   n = 2, 6, 10, 14, 18, 21, 22 passing through; its compensation tree takes K2 or K4 per
   operation. The direction bits of a vectoring reach the bank with its result, which writes
   them into the tile's record field: in S1's 2D processor they travel down the pipeline with
   it; the other processors (S4's 2D processor with ``DIR_READ``) read them, when the
   vectoring leaves, from the stages' direction registers of its stage slot and set. That is
   safe because in S2, S3 and S4 each of those registers is written once per pass of a tile
   (one RE vectoring; one IM vectoring per row), a later pass's vectoring of the same set
   (S4: IM 2 after IM 1 of row 2 for NR = 3, IM 3 after IM 2 of row 3 for NR = 4) issues only
   after results that its predecessor's rotations of that row wrote, and those left the
   in-order pipeline after its vectoring; and a stage slot takes no other tile before its last
   result is written. S1's processor, whose one register per stage the next row's vectoring
   overwrites a cycle or a few later, cannot do this. No angle datapath, no arctangent table.

Input controller and S1 (``vtm_qr_in_stage``)
   Each element of the input schedule is one IM 0 operation as it arrives: H[i][0] the vectoring
   of row i, the rest of the row its rotations. The first element claims an S2 slot (cleared,
   with the header, error flag and sizes of the tile); the first element also claims the tile's
   bank slot, and S2 is loaded with its index in the same cycle. Results go into the bank slot,
   tagged 1. The elements of a row come in order, the vectoring first, and rows and tiles one
   after the other, so every rotation reaches each micro-rotation stage after its own vectoring
   and before the next: S1's processor keeps one direction register per stage.

Output controller (``vtm_qr_out_stage``)
   Holds one tile, taken from S4 as its bank slot index, with the tile's header and error flag
   read from the bank at the load; it reads one bank column per cycle through the read port of
   that slot. It converts the tile as its words become final, which the tags tell (row i is
   final at tag min(2i + 2, number of passes): the last pass touching row i is RE i, or the
   tile's last pass), in this order: R column by column, two rows per cycle (column k in
   ceil((k + 1) / 2) cycles, six for NT = 4, the same count as eight units row by row took)
   through four shift-add units (the normalisation constants up to MOD_MAX, aligned to 2^-20,
   one tree per lane with the digits chosen by the tile's constellation, result two cycles
   later), then z vector by vector (rs(w, 5) and saturation to Q5.10). Entries outside the
   tile's NT x NT, below the diagonal, the diagonal's imaginary part and z at and above NT are
   0. R is converted while the tile's last y rotations are still in S4's processor; once R and
   every z are converted the vectors leave on consecutive cycles while ``qr_dist_ready_i`` is
   high (``spec/qr``). The direction record is copied from the bank in the cycle R is complete
   (its last vectoring was written before the last R word it feeds became final); the record of
   a ``TILE_H`` tile with ``group_last`` = 0 is offered from then on. The bank slot is released
   once every item is converted and S4 has signalled its last result; the controller is free
   for the next tile when every vector and the record have been taken and the slot has been
   released.

Global controller (``vtm_qr_global_ctrl``)
   Admission at a tile's first element: not while a direction record waits for
   ``qr_rep_ready_i`` if the new tile needs one (``spec/qr``, "Emission"); not while five tiles
   (``TilesMax`` in ``vtm_qr_engine``) are between their first element taken and their first
   vector taken; not before the spacing below has passed since the previous first element; and
   not while a compute stage's backlog is high, up to the engine's interval. S1 also needs a
   free bank slot and a free S2 stage slot.

   - Spacing: the next first element comes no earlier than the largest of (a) the entering
     tile's largest stage operation count (``qr_stage_ops`` counts the operations each compute
     stage issues for a tile of a size from the pass table, IM j: (NR - j)(NT - j + nvec), RE j:
     1 + 2 (NT - j - 1 + nvec); a stage issues at most one per cycle, so a tile cannot leave its
     busiest stage sooner), and (b) ceil(L / 5) for the entering tile and for every tile still
     inside, L the latency bound of the tile's size. The controller keeps (b) for the last four
     tiles admitted in a shift register; the tiles inside are the latest of them (tiles leave in
     order), as many as the tile count says. Both tables are constants filled at elaboration.
   - Latency bounds L: the largest latency ``make run-tb_qr_perf`` (seed 205) printed for each
     size, single tile or back-to-back stream, one y and four y (the four-y figure serves two
     and three y), on the RTL with the earlier spacing rule (operation count only), plus 24
     cycles, at most 200 (the target). These are measurements, not figures derived from the
     schedule. Spacings that follow (one y / four y): 1 x 1 15/18, 2 x 1 17/18, 2 x 2 21/25,
     3 x 1 20/19, 3 x 2 25/27, 3 x 3 31/35, 4 x 1 18/20, 4 x 2 29/36, 4 x 3 35/40, 4 x 4 39/40.
   - Why the count then holds no tile: suppose every tile n leaves before a_n + L_n (a_n its
     first element) unless it waits behind tile n - 1. By induction tile n - 1 has left before
     tile n + 4 arrives; while tile n is inside, each of the five spacings after a_n is at least
     ceil(L_n / 5), so tile n + 5 comes at a_n + L_n or later, when tile n has left. A tile that
     exceeds its bound is still held by the count (no overflow of the bank), only later.
   - Every spacing is at most 40 cycles (L at most 200, operation counts at most 36; checked at
     elaboration): a tile offered at the engine's interval is not held by the spacing or count.
   - Backlog: a counter per compute stage adds the admitted tile's operations for that stage and
     subtracts one per operation the stage issues; while a counter is above 100 (``BacklogMax``
     in ``vtm_qr_engine``) a tile waits, which bounds the time it waits behind the others
     inside, but never beyond 40 cycles after the previous first element. A stage owes
     operations only to tiles inside, so the count bounds the backlog as well (five tiles).

   The earlier rule (spacing by the operation count alone, backlog at most 100 without the
   40-cycle limit) admitted small tiles every 28 cycles or so behind a 4 x 4 tile of about 190
   cycles latency, so five tiles were inside before the oldest left and the count held the next
   one up to 48 cycles after the previous; and 4 x 4 tiles admitted 33 to 36 cycles apart
   filled S4's backlog, which then held a tile 43 cycles (``make run-top_qr_interval``, seed
   112). With the rule above ``make run-top_qr_interval`` passes: no tile kept waiting past 40
   cycles (40 the largest interval of a tile kept waiting), H-in to R-out at most 199 cycles
   (196 before S4's operand register; the CI run of ``e6c27d3``).
   ``make run-tb_qr_perf`` (seed 205, with S4's operand register): 4 x 4 with four y back to
   back at 40.00 cycles mean, largest 40, latency at most 199 (the earlier rule: 38.03, largest
   45, 192); the 40-cycle grid as before (every tile taken in its grid cycle, latency at most
   199); the smaller sizes back to back at their spacing above (15 to 40 cycles; the earlier
   rule 10.0 to 35.1); stream latencies within 4 cycles of the single-tile figures for NR below
   4, up to 21 above them for NR = 4.

Direction record
   Each tile's record (``vtm_dirrec_t``, layout in ``spec/qr``, "Direction record") lives in
   its bank slot's metadata until the output controller copies it. The claim of the S2 slot
   clears it and sets ``nr`` and ``nt``. Every vectoring brings its direction bits to the bank
   with its result (down S1's pipeline beside its operands, each micro-rotation register
   stage setting the bits of its own micro-rotations; from the stages' direction registers in
   the other processors, see "Processors") and its write-back sets one field: IM j row i takes {coarse, dir[15:0]};
   RE j takes dir[n][b] for the pass's processor (4D: n < 23, b < 3; Householder 3D: n < 17,
   b < 2; 2D: n < 16, b = 0), the rest of the field zero. Fields of passes a size does not have
   are never written and stay zero, as ``spec/qr`` requires. The package function
   ``qr_rec_mask`` marks the bits some size can set (``nr``, ``nt``; ``im[j][i]`` for i >= j;
   ``re[j]`` within the processors of the stages that run RE j for some size): 295 of the
   record's 554 bits; the bank and the output controller keep flops only for those, and every
   other bit reads 0.

Flow control and stalls
   - The processors never stall: every operation issued leaves its pipeline a fixed number of
     cycles later and is written into the tile's bank slot, wherever the tile is by then.
   - Inside a tile ``tb_qr_ready_o`` is high in every cycle: S1 needs no slot beyond the one
     claimed. At a tile's first element it is high only when the bank has a free slot, S2
     offers a free stage slot and the global controller admits the tile (fewer than five tiles
     before their first vector, the spacing and backlog rules above, no direction record
     waiting on ``qr_rep_ready_i`` if the new tile needs one). ``tb_qr_ready_o`` is a few gates from
     ``qr_rep_ready_i``, the header of the offered element and the slot state (the only
     combinational port-to-port path).
   - Back-pressure moves by whole tiles: a stage hands a tile on only into a free slot of the
     next stage; while ``qr_dist_ready_i`` is low the output controller keeps its tile, S4 keeps
     its tiles, and so on back to S2, which then offers no slot to a new first element.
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
   1     22/27
   2     35/44  50/60
   3     49/66  74/97    91/114
   4     55/72  111/135  136/159  155/177
   ====  =====  =======  =======  =======

   Smaller NT has fewer passes (2 NT - 1 for NR = NT, 2 NT for NR > NT) and so less latency;
   a stage with no pass for the size only hands the tile on.

   Streams, same run (outputs always ready, every result compared bit for bit with the
   reference model): 300 full-size tiles (4 x 4, four y) offered on a 40-cycle grid, with and
   without direction records: every first element taken in its grid cycle, latency at most 197.
   300 full-size tiles offered back to back: mean interval 40.00 cycles (largest 40), latency
   at most 197. Every smaller size back to back (40 tiles, one and four y): mean interval 15.0
   to 40.0 cycles, latency in the stream at most 176 (4 x 3 with four y). The targets (40
   cycles, 200 cycles) are met with 3 cycles of latency margin.

   The table and these figures are of the RTL as it stands: one compensation stage per
   processor (one cycle less per pass) and the folded Householder 3D processor (section
   "Processors": each S3 pass issues at most nine operations in eighteen cycles, so the 13 of
   RE 1 spread over 22 cycles instead of 13; its results come 20 cycles after issue, as
   before). Before it (``ced925e``, the same figures up to ``dc8b713``): 23/28;
   37/46, 53/63; 50/67, 77/91, 95/109; 57/74, 114/134, 141/159, 160/178 (rows NR = 1 .. 4),
   the streams at most 199 (S4's operand register had taken 3 of the 4 cycles of margin there
   were); before S4's operand register 4 x 4 was 157/175 alone and 196 in the streams. The
   intermediate RTL with two micro-rotations per 4D/2D and Householder 3D stage (not kept, it
   misses 2 ns) had 4 x 4 at 123/141 unfolded and 127/149 folded. The admission rule's latency
   bounds L (section "Global controller") are the measurements of the earlier RTL plus 24
   cycles and were not changed: they only space tiles, every spacing stays at most 40 cycles,
   and the largest latency measured above (197) is below each size's bound.

Area (make syn-qr, and a generic synthesis per module)
   Target: one engine at most 130,000 cells in ``make syn-qr`` (the macro-cell configuration
   has two engines); the reference design needs 36 kGE for the same 40-cycle 4 x 4 schedule
   (the thesis, section 5.8). Not met: best figure 276,017 cells (``make syn-qr``, see below;
   the RTL as it stands has no ``make syn-qr`` figure, see "Processors and gain compensation").

   History: ``make syn-qr`` counted 389,903 cells with a register bank per stage and 382,900
   with one shared bank of six slots (earlier runs). The reads of every stage from six slots
   cost about what the shared bank saved, and the processors were 165,000 cells of the 382,900.

   Changes of this round (the arithmetic and the schedule are unchanged: ``tb_qr_perf`` prints
   the same figures, every test compares bit for bit with the model):

   - Bank read ports (``vtm_qr_bank_rd``, above): one column read and one tag check per bank
     slot instead of a read of any column of any slot in each of S2, S3, S4 and the output
     controller and a tag read of any column of any slot per stage slot.
   - Five bank slots instead of six: the output controller holds the header, error flag,
     record, R and z of its tile and releases the bank slot once it is converted.
   - Four normalisation shift-add units instead of eight (R two rows of a column per cycle, the
     same six issue cycles for NT = 4).
   - Tags of 3 bits instead of 4 (a tag counts passes, 0 .. 7).
   - No flops for the 259 record bits no size sets (``qr_rec_mask``), in the bank and the
     output controller.
   - Direction registers sized per processor: S1 one per stage (was one per (bank slot, row));
     the RE set shares index 0 with IM row 0; the 4D/2D processor keeps one bit per IM row, and
     none in its 2D pass-through stages (was three); the Householder 3D processor one set per
     slot (was one per (slot, set)).
   - S2 and S3 hand on only the sizes of the header (the output controller reads the header
     from the bank).

   Measured:

   ``make syn-qr`` on the RTL as it stands less the one-hot request registers (commit of the
   read ports through the output controller; run on a ``git archive`` copy of it): 277,987
   standard cells, no macros (382,900 before this round, 27.4% fewer), 23,405 flops. Per
   module, from the flow's hierarchical cell report (``synth_stat.txt``), grouped by part:

   ==============================================  =======  ======  ========================
   Part                                            cells    flops   before this round
   ==============================================  =======  ======  ========================
   register bank (5 slots)                         71,057   10,090  89,604 (6 slots)
   bank read ports (9 requesters)                  16,793   0       (in the stages)
   S2 controller (stage, sequencers)               4,964    147     30,064 with its reads
   S3 controller                                   4,437    318     25,310 with its reads
   S4 controller                                   4,522    210     26,527 with its reads
   output controller, 4 shift-add units            18,860   1,883   45,053 (8 units)
   input controller and S1 2D processor            19,003   1,053   21,120 (processor)
   S2 4D/2D processor                              78,484   5,573   82,538
   S3 Householder 3D processor                     40,675   3,092   42,833
   S4 2D processor                                 18,563   1,004   18,966
   global controller, top                          629      35      1,245
   ==============================================  =======  ======  ========================

   The one-hot request registers (RTL as it stands) add 45 flops and their loads; their
   ``make syn-qr`` run is in "Timing".

   Generic synthesis of each module as its own top (Yosys ``read_slang`` of the engine's file
   list with ``--top <module>`` and its parameters, ``synth -top <module> -noabc``, ``stat``;
   Yosys's generic gates, flops included, no cell library; RTL as it stands less the one-hot
   request registers; a module alone loses the optimisation across its ports). The whole
   engine (the same script with ``--top vtm_qr_engine``): 265,919 gates for the RTL before
   this round (``git archive`` of that commit), 209,330 after the first set of changes above
   (all but the output controller's read through a port).

   ==============================================  =======  ======  ========================
   Part                                            gates    flops   note
   ==============================================  =======  ======  ========================
   register bank, 5 slots                          47,598   10,090
   bank read ports, 9 requesters                   8,497    0
   output controller (4 shift-add units)           17,345   1,875   R, z and record held
   input controller with S1's 2D processor         11,080   919
   S4 stage: controller and 2D processor           14,181   1,113   2D processor 11,171
   4D/2D processor (S2)                            66,960   4,809
   Householder 3D processor (S3)                   28,879   2,399
   ==============================================  =======  ======  ========================

   Processors and gain compensation (the round after; section "Processors"): one
   compensation stage in every processor, a compensation tree without sign extension, the
   record bits of S2, S3 and S4 read from the stages' direction registers instead of carried
   down the pipelines, and the Householder 3D processor folded (its micro-rotations twice
   through 9 stages). Same arithmetic, same schedule rules. Generic synthesis of each
   processor as its own top with the engine's parameters (Yosys ``read_slang`` of the
   engine's file lists, ``synth -top <module> -flatten -noabc``, ``stat``; generic gates,
   flops included; ``git archive`` of ``dc8b713`` before; "two per stage": the intermediate
   RTL with two micro-rotations per 4D/2D and Householder 3D stage, which misses 2 ns and was
   not kept; after: the RTL as it stands):

   ==========================================  ===============  ===============  ===============
   Processor                                   gates before     two per stage    gates after
                                               (flops)          (flops)          (flops)
   ==========================================  ===============  ===============  ===============
   S2 4D/2D (``SLOTS`` 4)                      66,504 (4,742)   63,074 (2,245)   64,735 (3,499)
   S3 Householder 3D (``SLOTS`` 2)             28,881 (2,399)   26,815 (1,052)   18,123 (1,073)
   S4 2D (``SLOTS`` 2, ``SETS`` 4)             11,232 (1,132)   10,611 (857)     10,611 (857)
   S1 2D (``SLOTS`` 1, ``SETS`` 1)             10,735 (952)     10,090 (765)     10,090 (765)
   all four                                    117,352 (9,225)  110,590 (4,919)  103,559 (6,194)
   ==========================================  ===============  ===============  ===============

   The whole engine the same way (``--top vtm_qr_engine``): 199,392 generic gates (18,842 flops)
   before, 182,504 (14,137) for the intermediate RTL with the folded two-per-stage Householder 3D
   processor, 184,480 (15,725) for the RTL as it stands. asap7 has no enable flop, so each flop with
   an enable is a flop and a 2:1 multiplexer in cells, and the cell count falls by more than the
   gate count. ``make syn-qr`` was started on the intermediate RTL but did not finish before the end
   of the round (the machine's synthesis slots were shared; two runs of about 70 minutes were
   stopped in the flow's technology mapping): there is no cell figure of this round's whole engine,
   and the 276,017 cells above remain the last measured one. ``make syn-unit UNIT=vtm_qr_proc3d``
   (flat, the default parameters: ``SLOTS`` 2, as S3) on the RTL as it stands (a ``git archive``
   copy): 18,916 cells, no macros; WC setup +462.5 ps (from a micro-rotation stage's operation
   register through the next stage's micro-rotation, logic depth 31), WC hold +67.2 ps, BC setup
   +1,263.9 ps, BC hold +30.8 ps: the folded Householder 3D processor meets 2 ns at both corners
   before placement. The last ``make syn-qr`` run above had S3's processor (then unfolded, two
   compensation stages) at 40,675 cells in the flow's hierarchical report; the two figures come from
   different runs (flat unit against hierarchical engine), so the difference, 21,759 cells, is an
   indication, not a measurement of the same netlist. ``make syn-unit UNIT=vtm_qr_proc4d`` (flat,
   default ``SLOTS`` 3; S2 has 4) on the RTL as it stands: 60,632 cells, no macros; WC setup +432.5
   ps (a compensation output register to an output port, which the constraints budget), register to
   register +456.7 ps (logic depth 30), WC hold +94.2 ps, BC setup +939.2 ps, BC hold +46.8 ps: it
   meets 2 ns at both corners before placement. The last ``make syn-qr`` run had S2's processor
   (``SLOTS`` 4, two compensation stages, record bits carried) at 78,484 cells in the hierarchical
   report; again different runs and a different ``SLOTS``, an indication only. ``make syn-unit
   UNIT=vtm_qr_proc2d`` (flat, default parameters: S4's ``SLOTS`` 2, ``SETS`` 4, operand register,
   record bits read from the direction registers) on the RTL as it stands: 16,413 cells; WC setup
   +472.8 ps (register to register, logic depth 30), WC hold +102.4 ps, BC setup +969.9 ps, BC hold
   +50.0 ps. The same unit runs on a ``git archive`` copy of ``dc8b713`` (before this round), for a
   before and after of the same target: ``make syn-unit UNIT=vtm_qr_proc3d`` 32,613 cells (WC setup
   +676.5 ps) before, 18,916 after (-13,697, -42%); ``make syn-unit UNIT=vtm_qr_proc2d`` 16,663
   cells (WC setup +359.2 ps) before, 16,413 after (-250, -1.5%). ``make syn-unit
   UNIT=vtm_qr_proc4d`` was not run on the copy (no slot in time). One micro-rotation module for
   the engine and the replay (46a38bb: ``vtm_qr_mrot`` with the vectoring decision, ``VEC``, and
   the gating derived from ``IN_*`` and ``LIVE``; ``vtm_qr_csd`` with ``ACC_W`` and ``ADD_BK``,
   defaults as before), each processor by ``make syn-unit`` (flat) on ``git archive`` copies of
   10d4e32 (before) and 46a38bb (after) in the same session: ``vtm_qr_proc2d`` 16,413 to 15,713
   cells (-700; WC setup +472.8 to +383.2 ps), ``vtm_qr_proc3d`` 18,916 to 19,066 (+150; its
   micro-rotations, ``vtm_qr_mrot3s``, are unchanged; WC setup +462.5 to +593.4 ps),
   ``vtm_qr_proc4d`` 60,632 to 61,860 (+1,228, +2.0%; WC setup +432.5 to +432.8 ps, register to
   register +456.7 to +467.9 ps). The micro-rotations of the 2D and 4D/2D stages were proved
   equivalent to the previous ones per instance (miters of the old and new modules, ABC
   ``iprove``; the 4D/2D stage's don't-care lanes 3, 4 of an IM vectoring excepted), so the
   differences are the synthesis's, not the function's; a variant that keeps the previous
   vectoring bits 1, 2 of a 2D vectoring (zero) gave 61,741 cells, so those bits are not the
   cause. The whole engine (``make syn-unit UNIT=vtm_qr_engine SYN_UNIT_HIER=1``) was not run.
   The micro-rotations themselves
   are about three quarters of each processor's gates (23 four-lane, 17 three-lane and 2 x 16
   two-lane four-, three- and two-operand sums of 24 bits; 9 three-lane in the folded S3), and this
   round did not make them smaller:

   - Word width: no low bit of a micro-rotation can be left out bit-exactly. Each output is x
     plus rounded shifted terms, so it keeps every fraction bit of x; the compensation rounds
     the exact product of the last word, which every one of those bits reaches; and the
     direction of a vectoring is the sign of the exact sum, which a carry from the lowest bit
     can change. The shifted terms already drop the bits below their rounding bit (a term is
     the shifted word and one carry-in). Only the top bit could go where ``spec/qr``'s bound
     allows it (23 bits in the 2D and Householder 3D processors, and in the first two 4D
     micro-rotations, whose gain so far is at most 2.65): about 4% of those sums, not done.
   - Gain compensation: one tree per lane and operation output, shared between K2 and K4 in
     S2 as before; the trees of the y lane of a 2D processor idle during vectorings (a
     vectoring keeps x only), but a rotation follows in the next cycle, so they cannot be
     shared.
   - Sharing between processors: S3 is busy 13 of 40 cycles; S1, S2 and S4 32, 36 and 28, so
     none of those three can take another's operations, and S3 alone could be folded, which
     was done (section "Processors").

   What the target needs (not done): the four processors were 156,725 of the 277,987 cells (56%; in
   generic gates about 118,000 of 200,000, 103,559 after the round above), already above 130,000
   cells on their own, and the bank's 7,040 matrix and 960 tag bits, each a flop with an enable
   multiplexer and a four-writer select, are most of the rest. The target needs both smaller
   processors and less storage, which this architecture (one operation per cycle per stage, the
   schedule the tags order, up to five tiles in flight for 200 cycles of latency at a 40-cycle
   interval) does not allow by local changes:

   - The processors cannot be folded where they are busy: S2 90% and S1 80% of each 40-cycle
     interval; S3 (33%) is folded now. Moving IM 1 of NR = 4 (21 2D operations) from S2 to S3 would
     not fit the folded S3 (13 + 21 operations at nine in eighteen cycles); with S3 unfolded and a
     2D mode in the Householder 3D processor (34 of 40 cycles) it would leave S2 15 4D operations,
     38%, so that the 4D processor could be folded instead (about half of its 63,000 gates, against
     the 9,000 the Householder 3D fold saved). Not done: it changes the pass table and the stage
     controllers.
   - Storage: five slots are the five tiles a 200-cycle latency holds at a 40-cycle interval;
     fewer slots hold the interval only with less latency.
   - Flop enables: asap7 has no enable flop, so each of the engine's flops with an enable
     (most of its 23,405) carries a 2:1 multiplexer; clock gating per register group through
     ``vtm_clk_gate`` would remove most of them (not tried: it changes every register group
     and its verification).
   - The thesis's figure comes from a fixed schedule: one tile per stage bank, written in
     place on the 40-cycle timetable, no tags, no slot pool, no issue arbitration, and
     processors and words sized for that schedule. With this engine's processor pipelines (11
     to 27 cycles, each pass waiting for its predecessor's results) such a timetable would
     need a stage to hold two tiles at once (S2 runs RE 0 of one tile while IM 1 of the
     previous waits for its results), which is the slot pool again.

Timing (make syn-qr)
   ``make syn-qr`` (synthesis with the layout flow, platform asap7, hierarchical, then timing
   of the synthesized netlist at both corners with ideal clocks, data pins only, 2.000 ns core
   clock, ports budgeted 30% of the period outside the engine, ``syn/qr/constraint.sdc``).
   Earlier runs: 388,160 cells, WC setup -29.4 ps (S2's operand path; the S2 operand register
   cut it); 389,903 cells, WC setup +275.6 ps; 382,900 cells (shared bank), WC setup +292.0 ps,
   worst path from S4's sequencer through the tag check, issue arbitration and operand read to
   its 2D processor's input register (logic depth 33), WC hold +70.2 ps, BC setup +674.8 ps,
   BC hold +32.4 ps.

   This round:

   - ``make syn-qr`` on the RTL less the one-hot request registers (the cells above): WC
     setup -299.1 ps, worst path from the output controller's bank slot register
     (``bank_release_slot_o``) through the read ports to S4's ``p0_y_q`` (logic depth 49), the
     path the timing check below had found; WC hold +70.2 ps; BC setup +686.2 ps
     (``qr_rep_ready_i`` to ``tb_qr_ready_o``); BC hold +32.4 ps. It misses 2 ns at the slow
     corner; the one-hot request registers are the fix.

   - A timing check of part of the engine, not a make target: S4, the output controller and
     the bank read ports (``vtm_qr_bank_rd``, nine requesters, five bank slots) in a wrapper,
     the bank contents held in a shift chain of flops and the other requesters at ports, run
     through the same flow steps as ``make syn-qr`` (``synth``, then ``syn/vtm_timing.tcl``
     on ``1_synth.odb``, ``syn/qr/constraint.sdc``). On the RTL of the first run above:
     internal WC setup -356.1 ps, from the output controller's bank slot register through a
     chain of ten buffers (600 ps: the register also drove the controller's column selects,
     about 1,000 loads, and the flow maps each module on its own, so the chain's place on the
     read ports' path was not seen), the read port's requester select, column and tag check,
     S4's issue arbitration and operand select to ``p0_y_q`` of its 2D processor (logic depth
     48). With the one-hot request registers of their own (RTL as it stands): internal WC
     setup +177.7 ps (depth 36, from the output controller's ``full_q`` to S4's ``p0_y_q``);
     the wrapper's own port paths fail and are not the engine's.

   - ``make syn-qr`` on the RTL with the one-hot request registers (rtl/qr of ``e2b3cd7``,
     before the admission change of the global controller; a ``git archive`` copy, 41 minutes,
     1.6 GB): 276,017 standard cells, no macros; WC setup +105.8 ps, worst path from the
     output controller's ``busy_o`` register to S4's 2D processor input ``p0_x_q`` (logic
     depth 35); WC hold +70.2 ps; BC setup +686.2 ps (``qr_rep_ready_i`` to
     ``tb_qr_ready_o``); BC hold +32.4 ps. Every path meets 2 ns at both corners before
     placement. The admission change after it (section "Global controller": a four-entry
     register of spacings and a maximum of five values) was not synthesized.

   - This round's RTL has not been timed by ``make syn-qr`` (the run was stopped unfinished, see
     "Area"). Against the RTL timed above, its register-to-register paths differ in: the
     compensation in one stage (a four-level carry-save tree, the carry of the low bits and a 24-bit
     add, after the last micro-rotation register); the folded Householder 3D stages (a 2:1 select of
     each term's shifted word and rounding bit before its sign, and in front of the first stage a
     2:1 select between the input stage and the returning operation); the record bits read through a
     select of the stage slot's direction registers on the way to the bank. The processors were
     timed alone, each with every one of its paths: ``make syn-unit UNIT=vtm_qr_proc3d`` (the folded
     Householder 3D processor) WC setup +462.5 ps and ``make syn-unit UNIT=vtm_qr_proc4d`` +432.5 ps
     (see "Area"); the engine as a whole was not. The intermediate RTL with two four-operand
     micro-rotations chained per stage was: ``make syn-unit UNIT=vtm_qr_proc4d`` (flat, on a ``git
     archive`` copy) reported WC setup -271.7 ps after synthesis, at the micro-rotation stages'
     registers, and -215.7 ps after 370 rounds of the floorplan's repair when stopped; it was not
     kept.

Zero and rank-deficient columns
   Nothing divides; every operation is the same arithmetic for every input, so a zero or
   dependent column gives the result ``spec/qr`` defines, with no X and no overflow (the C word
   bounds of ``spec/qr`` hold; the W saturation after each operation never acts).

Choices where ``spec/qr`` leaves room
   - Record timing: "each no later than the tile's last output vector" is read as offered no
     later than the first vector: the record is valid from the cycle R is converted, the same
     cycle the first vector can be valid. Vectors may leave while the record waits ("the engine
     may continue the tile"); the output controller, and with it the tile, is freed only when
     both are taken (the tile's bank slot is released earlier, once it is converted).
   - Admission limits (global controller: five tiles, spacing and backlog from the stage
     schedule): not in ``spec/qr``; they hold the latency of every tile of a back-to-back stream
     within the target instead of letting the tiles queue inside the engine.
   - Processor depth: the results of each processor are written into the register bank straight
     from its last register stage (no separate output register); the gain compensation takes
     one register stage, not two; and the Householder 3D processor runs its micro-rotations
     through its 9 stages twice (it accepts at most nine operations in eighteen cycles, not one
     per cycle as the reference's processors). So the processors have 10 (S1), 11 (S4, with its
     operand register), 26 (S2, with its operand register) and 20 (S3) cycles against the
     reference microarchitecture's 12, 12, 27 and 21. The bits are unchanged.

What was run
   After the micro-rotation module became the replay's too (46a38bb, ``vtm_qr_mrot`` with
   ``CW``, ``VEC``, ``IN_*``, ``LIVE``, ``ADD_BK``; ``vtm_qr_csd`` with ``ACC_W``, ``ADD_BK``):
   ``make lint-verilator-<top> lint-slang-<top>`` for ``vtm_qr_engine``, ``vtm_rot_replay``,
   ``vtm_top_testchip`` and ``vtm_top_macro``, ``make lint-format`` and ``make
   elab-vtm_qr_engine``: clean. The twelve ``tb_qr_*`` unit tests (MOD_MAX 256-
   and 64-QAM) pass bit for bit with the model, ``tb_qr_perf`` printing the latency table and
   the 40.00-cycle interval above unchanged (4 x 4 with four y: 177 cycles, 197 in the stream);
   ``make run-tb_qr_csd`` (now also the replay's one-stage forms on IN_W + P bits with the
   Brent-Kung adder: seven configurations, 2^23 to 2^26 codes each) passes; the fourteen
   ``tb_replay_*`` tests pass. ``make netlist-qr`` on the commit: 184,444 generic gates (Yosys
   675 s), and the six tests pass on the netlist (``tb_qr_directed`` 1,002 s with its build).
   Equivalence (Yosys to an AIG, ABC ``iprove``, miters in the build folder, not in the
   tree): every instance of the 2D stages' and the 4D/2D stages' micro-rotation (16 and 23)
   equals the previous ``vtm_qr_mrot`` with the previous stage's vectoring decision, all lanes
   and direction bits, except lanes 3, 4 and bits 1, 2 in a 2D vectoring, which were don't-care
   and now take the signs of lanes 3, 4. Planted in a copy of ``vtm_qr_mrot``: lane k counted
   live only in kinds of more than k + 1 operands (``q > k``) fails ``make
   run-tb_replay_random`` (13,981 z mismatches) and the 4D/2D and Re-pass miters. Not run:
   ``make netlist-qr-mod64``, the whole engine's synthesis, the macro-cell top-level tests.

   After the earlier processor changes (one compensation stage, record bits from the direction
   registers, the compensation tree without sign extension, the folded Householder 3D processor;
   and, not kept, two micro-rotations per 4D/2D and Householder 3D stage), each step on a copy of
   its RTL: ``make lint-verilator-vtm_qr_engine lint-slang-vtm_qr_engine`` clean; also ``make
   lint-slang-vtm_top_macro lint-slang-vtm_top_testchip lint-format elab-vtm_qr_engine`` clean on
   the RTL as it stands, and ``make lint-verilator-vtm_top_macro lint-verilator-vtm_top_testchip``
   clean on the RTL before its last step (which changed two stage counts); the twelve ``tb_qr_*``
   unit tests (MOD_MAX 256- and 64-QAM) pass bit for bit with the model, with every checker bound
   (the new ``vtm_qr_engine_proc3d_chk`` too); ``make run-tb_qr_csd`` passes (every input code of
   every configuration); the fourteen rotation replay tests (``tb_replay_*``, REC_DEPTH 8 and 4),
   which use ``vtm_qr_csd``, pass. Planted bugs, each in a copy: the +1 of each negative digit left
   out of the compensation's constant operand fails ``tb_qr_csd`` in every configuration; the second
   4D micro-rotation of a stage taking its vectoring directions from the stage's input fails
   ``tb_qr_random`` (26,134 mismatches: R 16,134, z 9,215, record 785); the Householder 3D stages'
   record read tied to slot 0 fails it (190 record mismatches), and S4's record read tied to set 0
   fails it (1,162 record mismatches); the folded processor's ``in_ready_o`` tied to 1 fails it on
   ``a_no_collision`` of ``vtm_qr_engine_proc3d_chk``. Not run: ``make syn-qr`` to its end (see
   "Area"), ``make netlist-qr`` (the large-build slot was taken by other builds for the rest of the
   round), ``make lint`` as a whole, the top-level tests.

   Before that round, after the micro-rotation stages took their arithmetic from
   ``vtm_qr_mrot``: ``make
   lint-verilator-vtm_qr_engine lint-slang-vtm_qr_engine`` and ``make elab-vtm_qr_engine``
   clean; the twelve ``tb_qr_*`` unit tests (MOD_MAX 256- and 64-QAM) and ``make
   run-model_qr`` pass, bit for bit with the model; ``tb_qr_perf`` printed the figures above.
   ``make netlist-qr`` on it (a ``git archive`` copy of the commit): 199,407 generic gates
   (the netlist script's count, not a cell count of the layout flow), and tb_qr_directed,
   tb_qr_random, tb_qr_stall, tb_qr_corner, tb_qr_perf and tb_qr_reset pass on the netlist.
   ``make netlist-qr-mod64`` and ``make syn-qr`` were not run on it (no large-build slot in
   time).

   Before that change, on the RTL as it stood then (the unit tests on a copy of it,
   ``TB_QR_RTL_F`` pointing at the copy's file list, so that edits could go on while they ran;
   the copy and the committed RTL differ only in comments):

   - Lint: ``make lint-verilator-vtm_qr_engine lint-slang-vtm_qr_engine`` and the same for
     ``vtm_top_macro`` and ``vtm_top_testchip`` (the tops that hold the engine): nothing
     reported. ``make lint-format`` (Verible, every file): clean. ``make elab-vtm_qr_engine``
     (Yosys elaboration): clean. ``make lint`` as a whole (every lint top) was not run.
   - Unit tests (``dv/tests/qr``, ``make run-<test>``): tb_qr_directed, tb_qr_random,
     tb_qr_stall, tb_qr_corner, tb_qr_perf, tb_qr_reset, and at MOD_MAX = 64-QAM tb_qr_mod64,
     tb_qr_directed_mod64, tb_qr_stall_mod64, tb_qr_corner_mod64, tb_qr_perf_mod64,
     tb_qr_reset_mod64 pass (R, z, the vector fields and every direction record bit for bit
     with ``vtm_model_qr``, the four checkers bound); the ten tile-buffer tests
     (``make run-tb_tilebuf*``, AXI_DW 128 and 64) pass. ``tb_qr_perf`` printed the same
     figures as before the change (above).
   - Top level, on a build of the RTL before the one-hot request registers (cycle for cycle the
     same engine; the unit tests print the same figures for both), in a copy of that commit:
     ``top_e2e_4x4_qam64`` and ``top_replay_random`` pass on both configurations;
     ``top_qr_interval`` fails as listed in the known failures (8 tiles of 3 x 3, 4 x 3 and
     4 x 4 taken 42 to 48 cycles after their engine's previous tile, target 40; H-in to R-out
     at most 195 cycles); ``top_throughput`` fails as listed (3.243 cycles per vector, target
     2.5, every vector bit-exact). The macro binary ran the two macro-only tests through
     ``make run-<test>``, and each configuration's binary ran the other two directly with the
     make target's arguments (the testchip build finished after the macro runs).
   - Planted bug, in a copy of the RTL (``TB_QR_RTL_F`` pointing at it): in the Householder 3D
     processor's micro-rotation stage 5 the direction register keeps its first direction bit
     inverted, so every RE rotation of S3 turns the wrong way in that micro-rotation.
     ``make run-tb_qr_random`` on the copy failed: 27,344 scoreboard mismatches in 2,582 tiles
     (R 13,879, z 12,633, record 832). A second planted bug, the output controller releasing
     the bank slot without waiting for S4's last result, passed ``tb_qr_random`` and
     ``tb_qr_stall``: it changes nothing, because S4 runs the tile's last pass whenever it runs
     any, and that pass's last operation writes row NT - 1 of the last y column, a word the
     controller converts, so the conversion cannot end before S4's last result; the condition
     is kept as an interlock.
   - Signed casts and bit-selects (Yosys ``read_slang`` sign-extends a bit-select or cast of a
     signed typedef'd vector where Verilator zero-extends): every bit-select of a
     ``vtm_qr_w_t``/``vtm_qr_c_t`` word that enters arithmetic is cast through ``unsigned'``
     (the rounding bits in ``qr_term`` and in the output stage's z conversion, the direction
     bits in ``vtm_qr_ms2d``); the others are sign bits used as conditions or in
     concatenations (``vtm_qr_ms3d``, ``vtm_qr_ms4d``, the processors' coarse rotation), or
     part-selects of the result's own width (``qr_sat_w``, ``sat_rz``); the size casts W to C
     (``vtm_qr_c_t'(...)`` in the processors) and of the input samples are sign extensions on
     purpose. Nothing needed a change. No netlist of the engine has been simulated.
   - ``make syn-qr``: see "Timing" above.
