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
one slot), ``vtm_qr_bank.sv`` (the register bank the stages share), ``vtm_qr_proc2d.sv``, ``vtm_qr_proc4d.sv``,
``vtm_qr_proc3d.sv`` (processors), ``vtm_qr_ms2d.sv``, ``vtm_qr_ms4d.sv``, ``vtm_qr_ms3d.sv``
(micro-rotation register stages), ``vtm_qr_csd.sv`` (shift-add constant multiplication),
``vtm_qr_out_stage.sv`` (output controller). Assertions: ``dv/checkers/vtm_qr_engine_chk.sv``
(engine ports), ``dv/checkers/vtm_qr_engine_stage_chk.sv`` (every compute stage) and
``dv/checkers/vtm_qr_engine_bank_chk.sv`` (the register bank).

Structure (the thesis, section 5.5)
   Input controller with S1 (2D processor) -> S2 (4D/2D configurable processor) -> S3
   (Householder 3D processor) -> S4 (2D processor) -> output controller; a global controller
   admits tiles. The register bank is one bank shared by the stages (the thesis draws a bank per
   stage): a tile keeps one bank slot from its first element to its last output vector, and the
   stages pass each other the slot's index, never its contents. Each compute stage has an
   operand multiplexer bank, a stage controller and its processor. Pass p of a tile is IM (p/2) for even p and RE (p/2) for odd
   p; ``QR_PASS_STAGE`` gives its stage, as in the table of ``spec/qr`` (IM 0 in S1, RE 0 of
   NR = 4 and IM 1 of NR = 4 in S2, every Householder 3D pass in S3, everything else in S4). A
   stage with no pass for a tile's size only passes the tile on, so a smaller NT takes fewer
   passes and less latency.

Register bank (``vtm_qr_bank``)
   Six tile slots (``QR_BANK_SLOTS``). Per slot: the working matrix in W words (Q6.15), H
   column c in bank column c, y vector v in bank column NT_MAX + v, rows 0 .. NR_MAX-1; a tag per
   real word; the tile's header, error flag and direction record. The input controller claims
   the lowest free slot with a tile's first element (tags cleared, header, error flag, sizes,
   record cleared); the output controller releases it when the tile is done. Writes: in each
   cycle one column from each of the four processors (S1 .. S4), in place, wherever the tile is
   in the pipeline; two processors never write the same word in one cycle (the bank checker
   asserts it), so a word's input is a one-hot select of four writers. A record field is wired
   only to the processors of the stages that run its pass for some size (``QR_PASS_STAGE``):
   IM 0 only from S1, IM 2, RE 2 and IM 3 only from S4. The tag is the number of passes applied to the word, so an
   operation of pass p may read a word whose tag is p, and its result is tagged p + 1. Every
   pass reads only words the previous pass wrote (the regions of the passes are nested, and each
   word is written once per pass), so the tags are the whole dependency check: no pending bits,
   no counters per word. Six slots: at most five tiles are between their first element and
   their first vector (global controller) and one more is in the output controller.

Stage controller (``vtm_qr_stage``, ``vtm_qr_seq``)
   Stage slots (S2 4, S3 2, S4 2) each hold the bank slot index of one tile and its sequencer;
   S2 takes a tile at its first element and keeps it through S1, its own two passes and the
   drain of its 27-cycle processor. One sequencer per slot walks the stage's passes for its tile in order: IM j issues the
   vectorings of rows j .. NR-1 (column j), then for each later H column and each y column the
   rotations of those rows; RE j issues the vectoring of the real parts of column j, then for
   each later column the rotation of the real parts and of the imaginary parts. An operation
   issues when all the words it reads carry its pass's tag; the oldest tile goes first, one
   operation per cycle. Issue order is what makes the implicit angle transfer safe: a rotation
   issues after its vectoring, so in the in-order pipeline it reaches every micro-rotation
   stage after the vectoring has left it; direction registers are kept per (slot, set), set =
   row for IM passes and one set for the RE pass.

   Hand-over: a tile moves to the next stage (its bank slot index and header, one cycle) in
   arrival order as soon as its stage has issued all its operations, the previous stage has
   finished writing it and the next stage offers a free stage slot. Results still in this
   stage's processor are then written into the same bank slot (tagged as usual): the stage
   slot keeps the index until its last result is written, and the next stage is sent a done
   pulse with it; it does not hand the tile on before that pulse, and the output controller
   does not release the bank slot before S4's. So a stage starts a tile while the previous
   stage's last results are still arriving, and the tags order the reads.

   Operand multiplexer bank: one column of the issuing tile's bank slot is read; an IM operation
   takes (Re, Im) of its row, an RE operation one part of rows row .. row + lanes - 1.
   Write-back: the result column goes to the tile's bank slot.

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
   with the header, error flag and sizes of the tile); the first element also claims the tile's
   bank slot, and S2 is loaded with its index in the same cycle. Results go into the bank slot,
   tagged 1.

Output controller (``vtm_qr_out_stage``)
   Holds one tile, taken from S4 as its bank slot index; it reads R row by row and z column by
   column from that slot. It converts the tile as its words become final, which the tags tell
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
   vector and the record have been taken and S4 has signalled its last result; then the bank
   slot is released.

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
   cycles (40 the largest interval of a tile kept waiting), H-in to R-out at most 196 cycles.
   ``make run-tb_qr_perf`` (seed 205): 4 x 4 with four y back to back at 40.00 cycles mean,
   largest 40, latency at most 196 (the earlier rule: 38.03, largest 45, 192); the 40-cycle grid
   as before (every tile taken in its grid cycle, latency at most 196); the smaller sizes back
   to back at their spacing above (15 to 40 cycles; the earlier rule 10.0 to 35.1); stream
   latencies within 2 cycles of the single-tile figures for NR below 4, up to 21 above them for
   NR = 4.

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
   300 full-size tiles offered back to back: mean interval 38.03 cycles (largest 45), latency
   at most 192. Every smaller size back to back (40 tiles, one and four y): mean interval 8.0 to
   35.1 cycles, latency in the stream at most 179 (4 x 3, four y). The targets (40 cycles, 200
   cycles) are met with 4 cycles of latency margin (the 40-cycle grid); the margin is small,
   and a schedule change of a few cycles per pass would use it up. (The RTL before the shared
   bank and the admission rules: 39.33 cycles, latency at most 196 back to back; the same
   single-tile latencies.)

Area (make syn-qr, and a generic synthesis per module)
   Target: one engine at most 130,000 cells in ``make syn-qr`` (the macro-cell configuration
   has two engines); the reference design needs 36 kGE for the same 40-cycle 4 x 4 schedule
   (the thesis, section 5.8).

   What was run:

   - ``make syn-qr`` (the flow's synthesis, hierarchical, asap7 cells): 389,903 cells for the
     RTL before the shared bank (earlier run), 382,900 for the RTL of the shared bank (one run,
     on a copy of that commit: ``make syn-qr SYN_QR_CONFIG=<copy>/syn/qr/config.mk``, so that
     edits made while it waited for the machine's build lock could not enter it; the RTL as it
     stands differs from that copy only in a literal's signedness in the global controller,
     which slang reported, the same comparison).
   - A quick generic synthesis of each submodule as its own top, on the RTL before (a copy made
     with ``git archive`` of the previous commit) and after the change: Yosys ``read_slang`` of
     the engine's file list with ``--top <module>`` and its parameters, ``synth -top <module>
     -noabc``, ``stat``. These are Yosys's generic gates, flops included, no cell library; the
     whole engine before counted 253,508 of them against 389,903 asap7 cells (about 1.5 cells
     per gate). A module run alone loses the optimisation across its ports, so the parts add up
     to a little more than the whole.

   Before (a bank per stage, whole-slot copies between them), generic gates:

   ==============================================  =======  ======  ========================
   Part                                            gates    flops   note
   ==============================================  =======  ======  ========================
   S2 bank (4 slots)                               45,702   9,356   35,136 multiplexers
   S3 bank, S4 bank (2 slots each)                 22,795   4,678   each
   output bank (1 slot)                            11,345   2,339
   S2 controller, operand and hand-over muxes      10,625   88      stage minus bank, proc.
   S3 controller, operand and hand-over muxes      4,608    0
   S4 controller, operand and hand-over muxes      4,306    39
   S1 2D processor (in the input controller)       11,928   1,275   32 operations per tile
   S2 4D/2D processor                              68,999   5,661   36 operations per tile
   S3 Householder 3D processor                     29,967   2,671   13 operations per tile
   S4 2D processor                                 11,399   1,105   28 operations per tile
   output stage: 8 shift-add units, conversion     17,473   1,721   R 4 cycles per tile
   global controller                               94       10
   whole engine (flattened)                        253,508  33,411
   ==============================================  =======  ======  ========================

   The operation counts are ``qr_stage_ops`` for 4 x 4 with four y; a processor takes one
   operation per cycle, so in each 40-cycle interval S1's processor is busy 80%, S2's 90%,
   S3's 33% and S4's 70%. A bank slot is 2,275 bits (matrix 1,408, tags 192; header, error
   flag, sizes and record 675), every bit a flop with about four multiplexers in front (its own
   stage's write, the forwarded write, the load, hold); nine slots held at most six tiles, and
   each hand-over copied a whole slot through a slot-wide multiplexer. Banks were 40% of the
   engine, processors 48%.

   After (one shared bank, slot indices handed over), generic gates, same method:

   ==============================================  =======  ======  ========================
   Part                                            gates    flops   note
   ==============================================  =======  ======  ========================
   shared bank, 4 slots (6 in the engine)          41,445   9,360   29,648 multiplexers
   shared bank, 2 slots                            20,799   4,680   about 10,300 per slot
   output stage (reads from the shared bank)       35,961   1,852   19,715 multiplexers
   input controller with its 2D processor          12,583   1,317
   the four processors                             122,293  10,712  as before (S1: 6 slots)
   ==============================================  =======  ======  ========================

   These generic counts come from a run made while the change was being written (the bank,
   output stage and input controller in their new form; the committed RTL differs from them at
   most in casts and comments); a run of the same script on the committed RTL waited for the
   build lock and had not run when this page was written.

   ``make syn-qr`` on the committed RTL: 382,900 cells, no macros (1.8% fewer than 389,903).
   Per module, from the flow's hierarchical cell report (``synth_stat.txt``; the parts below
   add up to 384,760, the report's own total for the hierarchy is 382,900):

   ==============================================  =======  ===============================
   Part                                            cells    note
   ==============================================  =======  ===============================
   shared bank (6 slots)                           89,604   stage banks: 102,600 gates
   S2 controller, operand and tag reads            30,064   reads from 6 slots
   S3 controller, operand and tag reads            25,310
   S4 controller, operand and tag reads            26,527
   sequencers (8)                                  1,500
   S1 2D processor                                 21,120
   S2 4D/2D processor                              82,538   23 x about 3,200 per stage
   S3 Householder 3D processor                     42,833
   S4 2D processor                                 18,966
   output stage: conversion and bank reads         30,173
   output stage: 8 shift-add units                 14,880   1,860 each
   global controller, top                          1,245
   ==============================================  =======  ===============================

   The four stage banks were 102,600 generic gates (about 154,000 cells at the ratio above), so
   the bank costs about 64,000 cells less than they did; the stages' and the output stage's
   reads from six slots (one column of any slot for the operands, and the word
   tags of any slot for each stage slot's readiness check) cost about as much more, so the
   engine is almost unchanged. The processors are 165,000 cells, 43% of the engine, already
   above the target on their own.

   What the target needs (not done): the processors are already half of the engine, so the
   target cannot be met by storage alone. The reference's figure implies the thesis's fixed
   schedule: one tile per stage bank, written in place on a 40-cycle timetable, with no tags,
   no slot pool and no issue arbitration. Steps that would each help, with their cost:

   - S3's Householder 3D processor is busy 13 of 40 cycles: running its 17 micro-rotations on
     9 register stages twice (one operation every other cycle) halves it (about 15,000 gates)
     and adds about 13 cycles to S3's share of the latency, which the 4-cycle margin does not
     cover unless another stage gives cycles back.
   - The output stage's eight shift-add units work 4 cycles per tile: two units would save
     about 12,000 gates and make the R conversion 16 cycles instead of 4.
   - Reads of the shared bank as explicit one-hot selects of (slot, column) instead of
     variable-index array reads, and the tag checks done once per bank slot instead of once per
     stage slot (at most one stage slot issues for a bank slot): fewer multiplexers in every
     stage and in the output stage.
   - RAM through ``rtl/common``: the access pattern does not allow it as the engine works now.
     Each stage reads one column per cycle, but four processors write any slot in the same
     cycle (four write ports), and a row-and-part bank of six slots is 1,056 bits, below the
     flow's 4,096-bit macro threshold.

Timing (make syn-qr)
   ``make syn-qr`` (synthesis with the layout flow, platform asap7, hierarchical, then timing
   of the synthesized netlist at both corners with ideal clocks, data pins only, 2.000 ns core
   clock, ports budgeted 30% of the period outside the engine, ``syn/qr/constraint.sdc``) was
   run twice on the RTL with a bank per stage, and once on the RTL as it stands.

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
   - Run on the RTL as it stands (shared bank, admission from the stage schedule; 39 minutes
     with the build lock): 382,900 standard cells, no macros; WC setup +292.0 ps, worst path
     from S4's sequencer (``col_q``) through the tag check, issue arbitration and operand read
     to its 2D processor's input register ``p0_y_q`` (logic depth 33); WC hold +70.2 ps; BC
     setup +674.8 ps (``tb_qr_data_i`` to ``tb_qr_ready_o``), BC hold +32.4 ps. Every path
     meets 2 ns at both corners before placement.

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
   - Admission limits (global controller: five tiles, spacing and backlog from the stage
     schedule): not in ``spec/qr``; they hold the latency of every tile of a back-to-back stream
     within the target instead of letting the tiles queue inside the engine.
   - Processor depth: the results of each processor are written into the register bank straight
     from its last register stage (no separate output register), so the 2D and Householder 3D
     processors are one cycle shorter than the reference microarchitecture's count (11 and 20);
     the 4D/2D processor spends that cycle on its operand register instead (27, as the
     reference). The bits are unchanged.

What was run
   - Lint, with ``vtm_qr_engine`` and ``vtm_tile_buf`` as tops: ``verilator --lint-only -Wall
     lint/verilator.vlt -f rtl/vtm.f --top-module <top>`` and slang with the Makefile's
     ``SLANG_FLAGS``; slang also with ``vtm_top_testchip`` and ``vtm_top_macro`` as tops (the
     tops that hold the engine): nothing reported. Verible format check of every file of
     ``rtl/qr`` and the checkers; Yosys elaboration of ``vtm_qr_engine`` as ``make elab`` does
     it: clean. ``make lint`` as a whole (every lint top) was not run.
   - Unit tests (``dv/tests/qr``, ``make run-<test>``), on the RTL as it stands: tb_qr_directed,
     tb_qr_random, tb_qr_stall, tb_qr_corner, tb_qr_perf, tb_qr_reset, and at MOD_MAX =
     64-QAM tb_qr_mod64, tb_qr_directed_mod64, tb_qr_stall_mod64, tb_qr_corner_mod64,
     tb_qr_perf_mod64, tb_qr_reset_mod64 pass (R, z, the vector fields and every direction
     record bit for bit with ``vtm_model_qr``, the three checkers bound); the six tile-buffer
     tests (``dv/tests/tilebuf``, AXI_DW 128 and 64) pass.
   - Planted bug, in a copy of the RTL (``TB_QR_RTL_F`` pointing at it): the bank's claim no
     longer clears the word tags, so a new tile's operation may read a word whose stale tag
     happens to match. ``make run-tb_qr_random`` on the copy failed: 3 scoreboard mismatches
     (R, z and record of one tile).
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
