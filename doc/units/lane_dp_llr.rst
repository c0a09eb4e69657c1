Discarded-path unit and last-level/LLR unit of the lane
=======================================================

RTL folder: ``rtl/lane``. This page describes ``vtm_dp_unit`` and ``vtm_llr_unit``, the two units
beside and behind the K-Best level stages of ``vtm_lane``. The algorithm, the tie rule and every
word length are fixed by :doc:`../spec/detect`; the interfaces to the level stages by
``rtl/lane/vtm_lane_pkg.sv`` (section "Interfaces").

Files
   ``vtm_dp_pkg.sv`` (bit-occurrence flags, inverse bit mapping, DP list pair, row slice),
   ``vtm_dp_zf.sv``, ``vtm_dp_nbo.sv``, ``vtm_dp_tag.sv``, ``vtm_dp_pack.sv``,
   ``vtm_dp_stage.sv``, ``vtm_dp_sort.sv``, ``vtm_dp_unit.sv``, ``vtm_dp_spath.svh`` (the paths
   as the packer's and the stage's registers and queues hold them, layers ROW .. NT_MAX-1, with
   their conversions; included inside ``vtm_dp_pack`` and ``vtm_dp_stage``, found through the
   include folder that ``lane.f`` names; the flattened Yosys netlists of ``vtm_dp_stage`` at ST
   1, 4, 6 with FWD_SLICE, and 3 in the test-chip set were the same as with the definitions in
   the modules, and ``vtm_dp_pack`` was proven equal, Yosys ``equiv_*``, not a make target);
   ``vtm_llr_pkg.sv`` (table, survivor list, block interfaces), ``vtm_llr_bank.sv``,
   ``vtm_llr_fill.sv``,
   ``vtm_llr_calc.sv``, ``vtm_llr_unit.sv``. The LLR unit also instantiates the level stage's
   ``vtm_kb_row``, ``vtm_kb_fc``, ``vtm_kb_sorter`` and ``vtm_kb_nc``; the DP unit uses
   ``vtm_kb_row``. Bound checkers: ``dv/checkers/vtm_dp_unit_chk.sv`` and
   ``dv/checkers/vtm_llr_unit_chk.sv`` (bind files ``vtm_dp_unit_bind.sv``,
   ``vtm_llr_unit_bind.sv``). Parameters of both units: K_MAX (2 .. 16) and MOD_MAX, checked at
   elaboration.

Interfaces
----------

``vtm_dp_unit #(K_MAX, MOD_MAX)``; arrays are indexed by the level stage ST = 0 .. KB_STAGES-1:

- ``clk_i``, ``rst_ni``.
- ``lvl_dp_ctx_valid_i[ST]``, ``lvl_dp_ctx_ready_o[ST]``, ``lvl_dp_ctx_i[ST]``
  (``vtm_lane_dp_ctx_t``): context of a vector at a DP level of stage ST.
- ``lvl_dp_kb_valid_i[ST]``, ``lvl_dp_kb_ready_o[ST]``, ``lvl_dp_kb_i[ST]`` (``vtm_lane_kb_t``):
  K_l; the last path carries dp_cnt = \|DP_l\|.
- ``lvl_dp_dp_valid_i[ST]``, ``lvl_dp_dp_ready_o[ST]``, ``lvl_dp_dp_i[ST]`` (``vtm_lane_dp_t``):
  DP_l in key order, nothing when dp_cnt = 0.
- ``dp_llr_cdp_valid_o``, ``dp_llr_cdp_ready_i``, ``dp_llr_cdp_o`` (``vtm_lane_cdp_t``): the
  chosen DPs completed to level 2NT, two per transfer in ascending (PED, DP id) order; one
  transfer with valid = 0, last = 1 for a vector without chosen DPs.

Index 0 is always level 1 and never a DP level: its inputs are not read and its ready outputs
are 1 (the checker asserts that stage 0 never offers anything). A vector with NT = 1 has no DP
level, so the DP unit never sees it and sends nothing for it.

``vtm_llr_unit #(K_MAX, MOD_MAX)``:

- ``clk_i``, ``rst_ni``.
- ``lvl_llr_ctx_valid_i``, ``lvl_llr_ctx_ready_o``, ``lvl_llr_ctx_i`` (``vtm_lane_ctx_t``): every
  vector's context from the last level stage.
- ``lvl_llr_kb_valid_i``, ``lvl_llr_kb_ready_o``, ``lvl_llr_kb_i`` (``vtm_lane_kb_t``):
  K_(2NT-1).
- ``dp_llr_cdp_valid_i``, ``dp_llr_cdp_ready_o``, ``dp_llr_cdp_i`` (``vtm_lane_cdp_t``), from the
  DP unit; not read for a vector with NT = 1.
- ``kill_mask_i`` (``vtm_ctx_mask_t``).
- ``llr_rob_valid_o``, ``llr_rob_ready_i``, ``llr_rob_data_o`` (``vtm_lane_out_t``): LLRs in memory
  order, the tag with ``killed`` ORed with ``kill_mask_i[tag.ctx]`` when the vector enters the
  output register, ``dp_used`` and ``relaxed_fills``.
- ``llr_cap_surv_o`` (``vtm_llr_surv_t``, K_LIMIT paths): the final survivor list, valid with
  ``llr_rob_valid_o``; entry e is the e-th path of the last-level expansion, entries at and above
  min(K, E) are zero. It is what the capture unit freezes; the words of the specification's
  survivor layout are the entry's symbols by level and its PED.

All ports are valid/ready with data held while valid and not ready; vectors leave in the order
they arrive.

Bit flags
---------

A path's bits are kept as flags, one per bit position and bit value: bit q = layer * 8 + j is bit
b(j) of the layer (b(2t) is bit c(t) of the real part, b(2t+1) of the imaginary part), flag
2q + v means "bit q equals v". ``path_occ`` maps the symbols of a path to its flags with the
inverse bit mapping of the specification (a few gates per symbol); a symbol 0 is not decided and
sets no flag. So the flags of a path at level l cover exactly the bits of levels 1 .. l, and no
level number is needed anywhere in the tables. The LLR unit outputs bit q at byte layer * m + j.

DP unit
-------

Beside level stage ST = 1 .. KB_STAGES-1 sits a ``vtm_dp_stage`` (row ROW = NT_MAX-1-ST/2, its
imaginary row for even ST); the last one is followed by the completion at the last level and the
sorter.

Slices (``vtm_dp_stage``)
   A context is taken when the stage's slice queue and two small size queues have room (three
   slices, two and four sizes: the DP chain lags the level pipeline by up to about \|DP_l\| cycles
   per level, so at small K several vectors' K-Best paths run ahead of their lists; the depths are
   measured bounds, section "Queue depths"). The slice holds only what
   the stage's completion reads: the vid, whether the vector is at level 2 here, the
   constellation, the clamped diagonal d of row ROW, the stage's part of z[ROW] (imaginary or
   real) and the coefficients r[ROW][ROW+1 .. NT_MAX-1] with the columns at and above NT already
   zero (so no NT is kept); ``vtm_kb_row`` derives the row constants from the queue head. Stage
   index 1 sees only level 2 (it is level 2 for NT = NT_MAX and skipped for smaller NT), whose
   list is empty: it has no slice queue, no completion and no completed-list queue. The last DP
   stage copies the real part of row 0 (d_0, Re z[0], r[0][1 .. NT_MAX-1] masked by NT) and the
   constellation into a queue (five vectors) for the completion at the last level. The stage
   reads from ``vtm_lane_dp_ctx_t`` only ``level``, ``ctx.vid``, ``ctx.params.nt``,
   ``ctx.params.modu``, row ROW of ``ctx.r`` from the diagonal on, ``ctx.z[ROW]`` and, at the
   last DP stage, row 0 of ``ctx.r`` and ``ctx.z[0]``.

Paths held by a stage
   A stage on row ROW never sees a decided symbol below layer ROW: its level's K-Best and
   discarded paths and the list completed to the level above decide layers ROW .. NT-1 only (on
   its imaginary row the real part of layer ROW is open too). The stage's queues (the discarded
   paths, the completed list) and the completion pipeline store layers ROW .. NT_MAX-1 only, and
   the bit-occurrence flags below ROW are left out of the flag queues and tables. The bound
   checker asserts the fact on the stage's three path inputs.

ZF completion (``vtm_dp_zf``)
   The list of a vector at level 2 is empty (one empty transfer made locally); otherwise it is the
   previous DP stage's output list, completed to level l-1. Two first-child computations per cycle
   in a five-stage pipeline: shift-add products (two adds each: (\|s\| - 1) / 2 recoded so that
   \|s\| = 1 + 2l + 8h with l in {0, 1, 2, -1} and h in {0, 1, 2}); L beside the multiples j d (j =
   1 .. M/2-1, shift-add from d, which is all that stage 1 keeps of the diagonal); the slicer
   beside e1; the 15 x 15 square as one multiply-add; the rounded saturating PED add. The slicer
   uses the symmetry of the specification's rule: with a = L for L >= 0 and a = ~L = -L - 1 for L <
   0, the M/2-1 comparisons a >= 2j d form a thermometer whose edge j gives \|c1\| = 2j + 1 (for L
   < 0 this is \|L\| > 2j d, the specification's rounding of a value on a threshold toward plus
   infinity), so it needs M/2-1 comparisons instead of M-1 and no negated thresholds. The edge
   selects t = 2j d, and one three-input add f = a - t - d gives e1 = L - c1 d as f for L >= 0 and
   ~f for L < 0; \|e1\| is kept as the ones' complement magnitude of f and a sign, u = min(\|e1\|,
   2^15-1) as a saturation flag, and the square is (v + neg)^2 = v^2 + neg (2v + 1). No error of
   any other odd c is formed. c1 is written at layer ROW. The row constants are sampled per
   pipeline stage with a vector's first pair. The framing (vid, valid, last) rides through, so an
   empty or half pair costs one slot and nothing else. A tap offers every pair again from stage 3,
   with c1 written and the PED not yet updated: the bits of the completed paths are final two
   cycles before their PEDs, and the bit-occurrence table needs only the bits. A pair leaves stage
   3 only once the tap has taken it (the last-level completion ties the tap's ready to 1).

Note bit occurrences (``vtm_dp_nbo``)
   The K-Best side ORs the flags of K_l (one path per cycle; the first path of a vector loads the
   accumulator, the thesis's reset-free mechanism) and queues the result with \|DP_l\| at the
   vector's last path (four vectors), so the level stage does not wait for the list. The list side
   ORs the flags of the completed list (two per cycle, from the ZF tap) and, with its last pair,
   merges them with the queued K-Best flags into the vector's token (two-entry FIFO). Taking the
   list from the tap rather than the ZF output lets the tagging start two cycles earlier; the
   completed pairs themselves go to the output queue from the ZF output. The inverse bit mapping
   is one of four fixed mappings chosen by the constellation (constant thresholds).

Tag discarded paths (``vtm_dp_tag``)
   DP_l (queued, 12 entries at K_MAX > 4, 7 at K_MAX = 4: section "Queue depths") is examined one
   path per cycle: chosen = OR(flags(path) AND NOT table); a chosen path ORs its flags into the
   table and is passed on, a path that is not chosen is dropped. The table comes from the token
   with the first path (no load cycle). A vector with dp_cnt = 0 takes one cycle.

Output list (``vtm_dp_pack``, merge in ``vtm_dp_stage``)
   The completed list goes into a queue of min(ceil(LIST_MAX/2), 8) pairs (the stage's DP store of
   the specification; section "Queue depths"); the chosen paths are packed into pairs, held in the
   packer's output register until the merge takes them. The merge sends a vector's completed pairs,
   then its chosen pairs (DP id order: earlier levels first, then DP_l order) through a second
   packer, which realigns the entries into full pairs (only a vector's last transfer may hold one
   entry). The completed list's last transfer is joined with the chosen list's first one when it
   holds fewer than two entries (up to three entries in one transfer; the packer takes a third entry
   while it holds none), and an empty chosen list ends the vector with the completed list's last
   transfer. So a vector leaves in max(1, ceil(A'/2)) cycles for A' entries, and the next stage's ZF
   needs as many.

Last level and sorter (``vtm_dp_unit``, ``vtm_dp_sort``)
   The last DP stage's list is completed at level 2NT (row 0, real part) with the forwarded
   slices, then sorted. The sorter inserts up to two keys per cycle into a register list of
   LIST_MAX keys (PED, DP id); the symbols of each entry are written once, at its DP id, into a
   table beside the list, and the output reads the symbols of its two entries through their ids
   (a 25-way multiplexer after the list's flops; the list moves 25-bit keys instead of 65-bit
   entries). Every arriving entry has a larger DP id than those held and path[0] of a pair a
   smaller one than path[1], so a strict PED comparison decides every place (the two entries of
   a pair are inserted one after the other within the cycle). After the vector's last pair the
   list leaves two per cycle from the head by shifting. Two lists and tables (ping-pong) overlap
   the arrival of one vector with the departure of the previous one.

LIST_MAX is the bound W of the specification: 25 with MOD_MAX = 256-QAM and K_MAX > 4, else 18.

Last-level and LLR unit
-----------------------

First children and loops (``vtm_llr_unit``)
   The context is split into three queues: row 0 for the FC block (two vectors), the sizes for the
   loops (six) and the tag for the output (ten: about 3K + 20 cycles of vectors at an interval of 4;
   the constellations for the relaxed fill nine; section "Queue depths"). K_(2NT-1) enters a
   two-entry input register (``vtm_fifo``, registered ready, one cycle), then ``vtm_kb_fc`` (row 0,
   real part) and ``vtm_kb_sorter``: the block's products start from flops, not from the port. Two
   ``vtm_kb_nc`` loops take the vectors in turn, each started with k = 2K-1, so a loop announces E =
   min(2K-1, n M) paths in key order and has two intervals per vector. The unit tracks which loop
   receives the sorter's pairwise hand-over.

Registered events
   No decision computed in a cycle drives the enables of a large register in that cycle. The
   three hand-overs of the unit are flops whose D inputs are decided one cycle ahead, from the
   state the blocks will have in the next cycle:

   - the loop's start (``start_q``, one per loop), which reaches the sorter's list, the loop's
     list and the bank: decided in the cycle before from "no start and no hand-over in this
     cycle" (then no loop takes a sorter pair, and the sorter still offers its vector in the
     next cycle, or offers it then because its last first child enters now), a context in its
     queue, the loop idle in the next cycle (idle, or announcing its last path) and the bank
     free in the next cycle (free, or taken then);
   - the relaxed fill's take of a complete bank (``take_q``), which loads the fill's bank
     register, releases the bank and writes the survivor queue: decided from the bank complete
     in the next cycle (complete and not taken now, or its loop's last announcement now), the
     fill's register free in the next cycle (free and not taken now, or handing over now) and the
     survivor queue's fill level in the next cycle;
   - the fill's hand-over to the LLR block (``res_load_q`` in ``vtm_llr_fill``), which loads the
     LLR block's input register and releases the DP table: decided from the fill's register
     holding a bank in the next cycle, its DP table complete then (or no DPs) and the LLR
     block's room in the next cycle (``res_ready_next_o``, from the D inputs of its input flag,
     last-chunk flag and assembly flag).

   Each prediction gives the cycle that a decision taken in its own cycle from flops would give,
   so the unit's cycle counts are those of that design, except that a start after a hand-over is
   decided in the cycle after the hand-over's last pair (one cycle later than the earliest
   possible start, well inside the interval: the next vector's start needs its own parents in
   the sorter and a free loop, which in a stream come later). The bound checker asserts, in the
   cycle of each event, the conditions it was predicted from (``a_start_ready``,
   ``a_start_free``, ``a_fill_take``, ``a_take_done``, ``a_res_load``).

Minimum-PED table (``vtm_llr_pkg``)
   The first path of the last-level expansion (the lowest-PED ZF path: the head of the sorter's
   hand-over and the first announcement, entry 0 of the survivor list) fills one value of every
   bit with its own PED before any other path can: in step 1 it is the first entry of the first
   pair, in step 2 the first announcement, and the relaxed rule fills only empty entries. So the
   table keeps that path's PED and bit values once and, per bit, only the other value's entry: 32
   entries of a filled flag and a PED instead of 64, plus 20 + 32 bits (724 bits instead of
   1,344). Entry 2q + v of the specification's table is (filled, PED of the first path) for v
   equal to the first path's bit and the kept entry for the other value; the LLR block computes
   D = PED_1 - PED_0 from the pair with one subtraction as before. The tables of the two banks,
   the fill's bank register and the LLR block's input register have this form. The bound checker
   asserts that a bank's first announcement carries the PED and bit values its table took at the
   start (``a_first_path``), which is what makes the form exact.

Bank (``vtm_llr_bank``, one per loop)
   Cleared when its loop starts a vector; the start takes the first path (the head of the
   hand-over with its last-level symbol) into the table. Step 1: the hand-over pairs are the ZF
   paths (first children at level 2NT) in ascending key order, so the first one with bit q = v
   gives the minimum for the bits of levels 1 .. 2NT-1 (its parent's symbols): a first fill, no
   comparator, two per cycle as in the thesis, Fig. 4.18. A pair's flags and PEDs are registered
   in the cycle of the hand-over and fill the table in the next cycle, so the loop's take (an
   announcement of that cycle) reaches only those registers; the last pair is taken at least one
   announcement before the last one, so its fill is in before the bank is complete. Step 2: each
   announcement fills the empty entries of its last-level bits; the first K announcements are
   the survivor list (with their number, min(K, E); the entries above it are zeroed once, at the
   survivor queue's output). A survivor path is stored without its symbols' least significant
   bits (a decided symbol is odd, so that bit is 1): 52 bits instead of 60 per path, in the banks
   and the survivor queue; the queue's output restores them and sets the symbols of the layers at
   and above NT to 0 (``vtm_llr_spath_t``). The bank is complete in the cycle after the loop's last
   announcement and its outputs come from flops; the loop starts its next vector in the cycle the
   bank is taken (a loop period of E + 1 cycles, at most 2K).

Relaxed fill (``vtm_llr_fill``)
   The sorted chosen DPs of a vector (two per transfer) fill a DP table of their own (64 flags:
   the first path of the vector is not known to it) with the first-fill rule, the first of a pair
   winning a flag both would fill, and note per flag the position of the DP that filled it; this
   happens while the vector's loop still expands. When the bank is complete the fill takes it
   into its own register, if that is free (the survivor list enters its queue, three vectors),
   and joins the two in the next cycle: a bit whose kept entry is empty in the bank takes the DP
   table's entry of the flag of that value. The take waits for the register to be free, not for
   the LLR block, so that it is decided ahead from flops; a bank complete in the cycle of a
   hand-over to the LLR block is taken one cycle later. That is what applying the DPs one by one
   to the still empty entries gives, since the first DP with a flag is the one that would fill
   it. The join passes two masks: the entries filled by the rule (relaxed_fills counts them) and
   the positions of the DPs that filled at least one (dp_used counts them). The constellation of
   each vector with NT >= 2 comes from a queue filled at the context input (the DP transfers
   carry no sizes). The DP table holds one vector: the DPs of the next vector wait in the DP
   sorter until the join.

LLR and output (``vtm_llr_calc``)
   Sixteen bits (two layers) per cycle in three stages: x = PED_other - PED_first (one
   subtraction; D = PED_1 - PED_0 is x or -x by the first path's bit, \|D\| is \|x\|, x's two's
   complement when its borrow is set), the 16 x 20 multiplies S \|D\|, then
   (S \|D\| + 2^17) >> 18 as the upper bits plus the rounding bit, the clip, and one negation for
   the sign (the sign of D, or +C / -C for a single hypothesis, XOR llr_inv). ceil(NT/2) cycles
   per vector (the layers at and above NT are skipped), so the block has slack at the shortest
   interval (4 cycles). The last-chunk decision is a flop; the input register has room when it
   is empty or its last chunk issues with the assembly register free, and the block tells the
   fill that room one cycle ahead. The two counters are the counts of the fill's masks, taken
   beside the first stage. The bytes go to an assembly register and then, in memory order and
   with the tag, to the output register.

Throughput, latency and buffering
---------------------------------

- DP stage: per vector max(1, ceil(A_in/2), n_l, \|DP_l\|, ceil(A_out/2)) cycles, which is at
  most I except for the DP-bound combinations of the specification (A_out <= W <= 2I for all
  other sizes).
- LLR unit: a loop needs 1 + E <= 2K cycles per vector and there are two (one loop announces
  one path per cycle, so it would need up to 2K cycles per vector against an interval of K);
  the relaxed fill's DP table max(1, ceil(A/2)) cycles (it takes the next vector's first DPs in
  the join cycle), its bank register two cycles; the LLR block ceil(NT/2).
- Latency (design figures): DP stage about 7 cycles after the later of its list and its DP_l
  (ZF 5, the CMP queue, the merge and the output packer; the table's token comes from the ZF tap
  3 cycles after the list's last pair, so the chosen paths are tagged while the completed list
  is still in the ZF); the last-level completion 6 and the sorter 1 more. Before the tap and
  the five-stage ZF a DP stage took about 9 + \|DP_l\| cycles from its list's last pair, more
  than the level pipeline's K + 6 per level when \|DP_l\| = K - 1, and the chosen-DP list of a
  vector with many DPs reached the relaxed fill after the bank was complete (seen with a cycle
  probe bound into a copy of the lane test build, not a make target: 13 cycles late at 4 x 4
  64-QAM K = 4, 5 to 7 at NT = 3 16-QAM K = 5); the lane's output then followed the DP side.
  LLR unit, from the first path of K_(2NT-1) to ``llr_rob_valid_o``, isolated
  vectors without back-pressure (the latency phase of the lane test, seed 1, with a cycle probe
  bound into a copy of the test build; not a make target): 29 cycles at NT = 4, K = 4; 45 at
  K = 10; 50 at NT = 3, K = 12; 63 at NT = 4, K = 16, i.e. about 3K + 15 for large K: K - 1
  cycles for the parents to arrive, 8 for the first-child block, the sorter and the hand-over,
  2K - 1 announcements, one for the join and NT + 4 for the LLR block (one layer per cycle in
  that measurement; two since) and the output register; one more cycle since for the input
  register of K_(2NT-1), and one more for the bank's completion from flops (the bank is
  complete in the cycle after the last announcement, section "Bank"); neither measured again by
  the probe. The registered start, take and hand-over (section "Registered events") keep these
  counts (the lane test's latencies are the same cycle for cycle). The lane's latency with the
  bank's registered completion: section "Checks run".
  The specification's latency formula gives the last level and the LLR unit (I + 6) + (I - 1) +
  20 = 2K + 25 cycles, which the unit exceeds for K > 10 (by 6 cycles at K = 16): the last
  level's expansion cannot start before its last parent is in the sorter, so its 2K - 1
  announcements follow the K parents instead of overlapping them. The lane test checks the
  latency of the whole lane only.
- Every queue is in vector order and every block waits only for data of the same or an earlier
  vector, so back-pressure never deadlocks: the K-Best and DP streams of a level stage are
  absorbed by the DP stage (K-Best flags queued at the last path, DP_l queued) without waiting for
  the list from the stage above. The relaxed fill's DP table waits only for the bank of its own
  vector, and that bank depends only on the K-Best paths of the same vector.
- DP-bound sizes: the RTL has no list of them. Every place a chosen-DP list passes (the DP
  stages' ZF input and output, the last-level completion, the DP sorter's input and output, the
  relaxed fill's DP table) costs max(1, ceil(A/2)) cycles for a list of A entries, so a vector
  holds a place longer than I cycles only when its own list is longer than 2I, and the worst
  case of a size is max(I, ceil(W/2)) with the bound W of the specification. The specification's
  table of DP-bound combinations is the set of sizes with W > 2I (recomputed from its bound
  formula for every NT, constellation and K while writing this page; the list agrees). The lane
  test measures the interval only for sizes that are not DP-bound.

Queue depths
------------

The depths of the DP unit's and the LLR unit's queues (``vtm_fifo``) are measured bounds. A probe
(a throw-away module bound to every ``vtm_fifo`` of a copy of the lane test build in the build
folder, not a make target) recorded each queue's highest fill level after reset over the 16
lane tests (``make run-tb_lane_<test>`` and ``make run-tb_lane_tc_<test>`` for sizes, streams,
interval, corners, ties, pressure, latency and dp_hold, each on its fixed seed) and the combined
test (``+TEST=all``, seeds 1 and 7, 12,199 vectors each), on the RTL before the change. Each new
depth is that level plus one (the largest over the queues of one kind and both parameter sets),
so no queue was full in any of those runs, and every one of them runs cycle for cycle as with
the old depths (checked: section "Checks run").

========================================  ===============  =============  =============
queue (instance)                          before           highest mc/tc  after
========================================  ===============  =============  =============
slices (``u_slc_fifo``)                   8                2 / 2          3
K-Best side sizes (``u_kbi_fifo``)        8                1 / 1          2
list side sizes (``u_lsi_fifo``)          8                3 / 3          4
K-Best tokens (``u_nbo.u_kbq_fifo``)      6                3 / 3          4
tokens (``u_nbo.u_tok_fifo``)             2                2 / 2          2
completed pairs (``u_cmp_fifo``)          13 (mc), 9 (tc)  7 / 6          8
discarded paths (``u_dp_fifo``)           15               11 / 6         12 (mc), 7 (tc)
last-level slices (``u_fin_slc_fifo``)    8                4 / 4          5
LLR tags (``u_tag_fifo``)                 12               9 / 9          10
LLR constellations (``u_dpm_fifo``)       12               8 / 7          9
LLR sizes, rows, survivors, K_(2NT-1)     6, 2, 3, 2       6, 2, 3, 2     unchanged
========================================  ===============  =============  =============

(mc: K_MAX = 16, 256-QAM; tc: K_MAX = 4, 64-QAM; the DP queue's depth is 12 for K_MAX > 4 and
7 otherwise, the completed-pair queue's min(ceil(LIST_MAX/2), 8).) Flop bits of the DP unit's
queues by ``make stat-lane-dp``: 19,177 before, 11,956 after (section "Size of the DP unit").

What this does not show: the tests draw random SNRs, so their chosen-DP lists are short
(``tb_lane_dp_hold``: longest lists 7 to 10 entries where the bound W allows up to 25). A
vector with a list near W can now fill the completed-pair queue (8 pairs where its list has up
to 13) and stall its stage's ZF for a few cycles, and a run of such vectors can fill the size
and token queues (three or four vectors) and stall the level stage, where the old depths gave
more room; the old completed-pair queue was itself one list deep, not a bound either. Whether
this lengthens the interval of a size that is not DP-bound was not measured (no test drives
lists at their bound). Back-pressure cannot deadlock at any depth of one or more (section
"Throughput, latency and buffering": every queue is in vector order and no block waits for a
later vector), so a shallower queue can cost cycles, not correctness.

Decisions
---------

- NT = 1: the DP unit sees no vector and sends nothing; the LLR unit takes no DP transfer for it
  (the package text asks for at least one transfer per vector, which the DP unit cannot produce
  for a vector it never sees).
- ZF completions: two per DP stage and two for the last level (twelve at NT_MAX = 4; stage
  index 1 has none), not a pool shared by the stages. Counted from the specification's bound
  (section "Discarded-path unit"; every NT, constellation and K, the completions of levels
  3 .. 2NT with A_(l-1) at its bound): a pool that keeps every size that is not DP-bound at one
  vector per I cycles needs at least 7.0 completions per cycle with no slot lost (4 x 4 256-QAM
  K = 12: 84 completions in 12 cycles; 4 x 4 64-QAM K = 10 needs 5.7), and one that keeps the
  specification's rule that only a vector whose own list is longer than 2I stalls needs 10.4 per
  cycle (4 x 4 256-QAM K = 5, lists up to 2I at every level, 52 completions in 5 cycles). A
  shared unit must serve every row (three coefficient columns, a row-constant multiplexer and
  the pair routing to and from six places) where the per-stage units have one to three columns
  fixed by their row, so a pool of 11 saves one slicer, square and PED add and adds more in
  multiplexers; a pool of 7 would change the interval rule of the specification, which this
  page does not do. The DP-bound list is unchanged.
- Step 1 of the last level (minimum PED of the ZF paths) is a first fill over the sorter's sorted
  hand-over instead of comparators; it gives the same minimum.
- The survivor list is an output of the LLR unit (``llr_cap_surv_o``) beside the lane output,
  since ``vtm_lane_out_t`` has no field for it.
- The kill mask is applied in the LLR unit's output register.
- The relaxed fill keeps its own DP table and joins it with the bank instead of applying the
  DPs to the bank after the expansion: the result is the same (the first DP in (PED, DP id)
  order with a flag is the one that fills it when the flag is empty), and the DPs' cycles
  overlap the expansion.
- The minimum-PED table keeps the first path's entry once (section "Minimum-PED table"): it is
  the same entry in every bit, so 32 entries suffice where the specification's table has 64. The
  relaxed fill's DP table keeps 64 flags: the DPs of a vector may arrive before its bank knows
  its first path, and waiting for it would tie the DP input to the loops' start.
- The hand-overs inside the unit are registered events decided one cycle ahead (section
  "Registered events") rather than decisions of their own cycle: each reaches the enables of a
  register of hundreds to thousands of flops, which the hierarchical synthesis of make synth
  (no optimisation across kept modules) could not fit in one cycle behind a decision.

Synthesis
---------

``make syn-lane-llr`` (``dv/mk/rtl_lane_dp.mk``): ``vtm_llr_unit`` alone at the macro-cell
parameters (K_MAX = 16, 256-QAM), OpenROAD flow scripts, asap7, ``syn/lane/llr_config.mk`` with
``syn/lane/constraint.sdc`` (2 ns, 30 % of the period for each side of a port), timing of the
synthesized netlist at both corners by ``syn/vtm_timing.tcl`` (ideal clock, data pins only),
checked by ``syn/check_timing.sh``; work folder ``build/rtl-lane-dp/syn``.

- First run, on the earlier relaxed fill (the DPs applied to the bank two per cycle, with the
  64-flag count in the same cycle) and a one-layer-per-cycle LLR block: 232,838 cells, no RAM
  macro; worst setup slack -204.4 ps at the slow corner (WC), from ``dp_llr_cdp_i`` to the fill's
  counter register (logic depth 32: bit flags, the 64-flag count, the counter add); +626.0 ps at
  BC; worst register-to-register setup slack +303.7 ps (WC); hold +88.1 ps (WC), +41.6 ps (BC).
  The target failed on that one input path.
- The relaxed fill was then rebuilt (DP table and one-cycle join, counts from registers in the
  LLR block) and the LLR block widened to two layers per cycle (16 multipliers of 16 x 20 bits,
  one per lane and stage, as before). Second run of ``make syn-lane-llr``, on the
  final RTL of this page: 261,382 cells, no RAM macro; worst setup slack -29.5 ps at WC, from
  ``lvl_llr_kb_i`` to the first pipeline register of the level stage's first-child block
  (``vtm_kb_fc``, logic depth 31, an input path with 70 % of the period); +639.5 ps at BC (from
  ``llr_rob_ready_i`` to ``dp_llr_cdp_ready_o``); worst register-to-register setup slack
  +330.8 ps (WC, in the LLR block's multiply stage); hold +86.8 ps (WC), +40.3 ps (BC). The
  relaxed fill's path of the first run is gone. The target still FAILED, on the input path of
  ``vtm_kb_fc``.
- Since then the unit registers ``lvl_llr_kb_i`` (two-entry input register, section "First
  children and loops"), so the first-child block's products start from a flop. Third run of
  ``make syn-lane-llr``, on the RTL of this page: 261,873 cells, no RAM macro; worst setup slack
  +205.6 ps at WC, from ``dp_llr_cdp_i`` to the relaxed fill's position table
  (``u_fill.dpos_tab_q``, logic depth 30: the symbols' bit flags, the first-fill masks and the
  table's enable); +662.6 ps at BC (from ``llr_rob_ready_i`` to ``dp_llr_cdp_ready_o``, depth 8);
  worst register-to-register setup slack +374.2 ps (WC, an NC loop's head into its list, depth
  34); hold +87.1 ps (WC), +40.6 ps (BC), both a FIFO pointer's own feedback. The target PASSED:
  the unit meets 2 ns at both corners, and no RTL change was needed.
- In the hierarchical netlist of ``make synth`` (keep size 10,000) the same RTL failed inside
  the lane: -337.2 ps at WC, 8,334 endpoints, all from the LLR block's chunk counter through the
  issue and hand-over logic to the enables of the sorter's list, the banks' tables and the
  fill's register (:doc:`../synthesis`). ``make syn-unit UNIT=vtm_llr_unit SYN_UNIT_HIER=1``
  (hierarchical, the platform's keep size 1,000, ``syn/unit.sdc``) on that RTL: 285,560 cells,
  of them (the flow's ``synth_stat.txt``, hierarchy part) ``u_calc`` 44,773, ``u_sorter``
  42,085, the NC loops 36,561 and 34,822 (each with its ``vtm_kb_sib`` of 1,456), ``u_fc``
  25,312, the banks 24,001 and 25,844, ``u_fill`` 22,374, the survivor queue 10,619, the tag
  queue 5,987, ``u_row`` 1,194 and 11,988 in the unit itself (the small queues among them). Its
  timing was not completed: the run was stopped in the floorplan's timing repair to free the
  synthesis lock for other runs; the flow's own report before that repair (``floorplan`` step,
  ``2_1_floorplan.log`` of the work folder, not ``syn/vtm_timing.tcl``) gave WNS -485.0 ps with
  14,945 violating endpoints, the worst ``u_fill/res_q[1278]`` (the fill's bank register; the
  log names the endpoint only).
- The registered events and the compact table (sections "Registered events" and "Minimum-PED
  table") are the answer to that failure and the first step of the unit's area: the tables of the
  banks, the fill's register and the LLR block's input register halve, and so does the fill logic
  of the banks and the join. ``make syn-unit UNIT=vtm_llr_unit SYN_UNIT_HIER=1`` on this RTL was
  queued behind other syntheses and had not run when this page was written: no cell count or
  slack of the new RTL is measured yet. Storage only, by a Yosys elaboration run by hand (not a
  make target: ``read_slang`` of ``rtl/vtm.f`` with top ``vtm_llr_unit``, ``proc``,
  ``opt_clean``, ``stat -width``, whole unit flattened, flop bits summed over the flop cells'
  widths): 26,951 flop bits and 3,584 memory bits (the queues' buffers) on the RTL measured
  above, 24,628 and 3,594 with the compact table (2,313 bits fewer, mostly the four 64-entry
  tables), 24,247 and 3,344 with the survivor paths stored in 52 bits (631 fewer again).
- Second area step of the LLR unit: the tag queue (12 to 10 vectors) and the relaxed fill's
  constellation queue (12 to 9) by the measured bounds of section "Queue depths", and the row
  setup building d alone (``DMUL_ALL = 0``; ``vtm_kb_fc`` reads only ``dmul[1]``). About 200
  flop bits; the lists, loops and first-child block (``vtm_kb_sorter``, ``vtm_kb_nc``,
  ``vtm_kb_fc``, most of the unit) are the level stage's modules and were not changed here.
  ``make syn-unit UNIT=vtm_llr_unit SYN_UNIT_HIER=1`` on this RTL (from a copy of the tree in
  the build folder): 238,839 cells after synthesis (the flow's ``synth_stat.txt``), against
  239,049 on the RTL before the level stage's key-and-slot lists (no run on the RTL just before
  this step: it was queued and withdrawn to leave the synthesis slots to the DP unit's and the
  test-chip lane's runs). By submodule, that run's figure first: the NC loops 35,154 and 35,083
  -> 45,854 and 45,903 (each with its ``vtm_kb_sib`` of 1,456; the key-and-slot loop is larger,
  as in the level stage), the sorter 39,518 -> 33,247, the LLR block 39,864 -> 39,434, the
  first-child block 24,391 -> 17,311, the fill 19,630 -> 17,463, the banks 8,657 and 8,889 ->
  7,007 and 7,015, the survivor queue 9,295 -> 9,295, the tag queue 5,987 -> 5,110, the unit's
  own logic (its small queues and the row setup) 8,288. The target PASSED: 206,179 cells and no
  RAM macro in its report (the floorplanned database), worst setup slack at 2 ns +382.1 ps at WC
  (register to register, inside ``u_fc``, depth 31) and +1,082.6 ps at BC, hold +80.4 ps (WC)
  and +37.2 ps (BC); 30 min of wall time, 1.39 GB peak.

Size of the DP unit
-------------------

Cells of ``vtm_dp_unit`` at the macro-cell parameters: 379,059 in the hierarchical synthesis of
the whole lane (:doc:`vtm_lane`, ``make syn-unit UNIT=vtm_lane SYN_UNIT_HIER=1``), before the
changes of this page's sections "Slices", "Paths held by a stage", "ZF completion" and "Last
level and sorter". ``make syn-unit UNIT=vtm_dp_unit SYN_UNIT_HIER=1`` (the unit alone, default
parameters, hierarchical) on the RTL of the first two steps (ZF products still in three adds;
the third step was committed a minute after that run began): PASSED, 225,593 cells and no RAM
macro in the target's report (the floorplanned database), worst setup slack at 2 ns +205.2 ps at
WC (register to register, from the sorter's ``wsel_q`` to the last DP stage's discarded-path
queue, logic depth 41) and +980.3 ps at BC, hold +79.1 ps (WC) and +36.7 ps (BC), no failing
endpoint. Per kind of submodule, from the synthesis report before the floorplan, the same
target on the RTL before the changes (base) beside it (the FIFOs below the keep size are
flattened into their parents, which moves some of them into ``vtm_dp_stage``)::

   kind                     base     after
   vtm_dp_zf             156,357    75,367
   vtm_fifo cmp           50,568    34,508
   vtm_dp_sort            31,747    28,585
   vtm_dp_stage            8,159    21,857
   vtm_dp_pack            20,724    20,724
   vtm_dp_nbo             42,947    16,069
   vtm_fifo slc           39,824    13,132
   vtm_fifo dp            27,234    12,183
   vtm_kb_row              8,412     7,164
   vtm_fifo fin_slc        6,662     4,917
   vtm_dp_tag             13,397     4,332
   total                 406,039   238,846

The base run's floorplan and timing had not finished when this page was written (its cell
figure in the target's report and its slack are missing). Hierarchical synthesis keeps each
packer a module of its own, so the constant layers below a stage's row are not removed there
(each packer is the same 1,727 cells).

``make stat-lane-dp`` counts the elaborated RTL (each module alone, so a constant that crosses a
module boundary is still counted; not asap7 cells), before and after, per kind of submodule
(instances; flip-flop bits; adder, subtractor and comparator bits; multiplexer bits;
multipliers)::

   kind          inst      flop bits       arith bits          mux bits      mul
   fifo tok       6/6     948     660      42      42     1434     1002    0   0
   fifo kbq       6/6    2532    1668     108     108     5862     3846    0   0
   dp_pack      12/12    2376    2376      96      96    20952    20952    0   0
   dp_tag         6/6     390     390    5562    2136    14628     1404    0   0
   fifo dp        6/6    5598    4248     144     144    11544     8754    0   0
   fifo cmp       6/5   10170    6915     144     120    22644    15390    0   0
   dp_nbo         6/6     786     786   15156    6372    69252     3996    0   0
   dp_zf          7/6   11883    5954   22606    8216    15288     4794   13  12
   kb_row         7/6       0       0    1471    1266      489      474    0   0
   fifo lsi       6/6     474     474     120     120      936      936    0   0
   fifo kbi       6/6     186     186     120     120      360      360    0   0
   fifo slc       6/5    8490    3979     120     100    16968     7948    0   0
   dp_sort        1/1    3321    3321    1015    1015    16286    10446    0   0
   fifo fin_slc   1/1    1415    1047      20      20     2828     2092    0   0
   dp_stage       6/6       6       6       0      54    16512    16175    0   0
   total                48575   32010   46724   19929   215983    98569   13  12

The queues and pipelines now store 34 % fewer flip-flop bits, the operators are 57 % fewer bits
and the multiplexers 54 % fewer. The largest parts left are the ZF completions, the completed-
list queues (the DP store of the specification), the sorter and the packers. The packers' and
the merge's multiplexers include the layers below the row, which are constant 0 at their
inputs: the same count on the flattened unit (a throw-away Yosys run, not a make target) gave
10,836 multiplexer bits in the packers against 20,952.

Second area step (queue depths, packers, row setup). ``make stat-lane-dp`` before (the RTL of
the table above) and after: the queues by the measured bounds of section "Queue depths"; the
packers hold layers ROW .. NT_MAX-1 only (``vtm_dp_pack`` has the stage's ROW as a parameter;
before, each packer held all four layers and the hierarchical synthesis could not remove the
constant ones, 1,727 cells per packer); the row setups of the completions build d alone
(``vtm_kb_row`` with ``DMUL_ALL = 0``: the completion makes its multiples of d itself and never
read the others); the completions' first stage reads the row's coefficients from the row setup
with every pair instead of keeping a copy (the user holds the row until the vector's last pair
is accepted, as ``vtm_dp_zf``'s header always required)::

   kind          inst      flop bits       arith bits        mux bits
   fifo tok         6     660     660      42      42     1002     1002
   fifo kbq         6    1668    1122     108      84     3846     2232
   dp_pack         12    2376    1836      96      96    20952    20952
   dp_tag           6     390     390    2136    2136     1404     1404
   fifo dp          6    4248    3420     144     144     8754     7926
   dp_nbo           6     786     786    6372    6372     3996     3996
   fifo cmp         5    6915    4275     120     100    15390     8540
   dp_zf            6    5954    5570    8216    8216     4794     4410
   kb_row           6       0       0    1266      36      474      474
   fifo slc         5    3979    1504     100      50     7948     2515
   fifo lsi         6     474     258     120      84      936      504
   fifo kbi         6     186      60     120      42      360      102
   dp_sort          1    3321    3321    1015    1015    10446    10446
   fifo fin_slc     1    1047     657      20      16     2092     1184
   dp_stage         6       6       6      54      54    16175    16175
   total                32010   23865   19929   18487    98569    81862

(The packers' multiplexer bits are counted before Yosys removes the constant inputs, so they do
not move in this count; their flop bits do.)

``make syn-unit UNIT=vtm_dp_unit SYN_UNIT_HIER=1`` on the RTL of this step (run from a copy of the
tree in the build folder, so that the run's RTL is fixed while it waits for a slot): 182,740 cells
after synthesis (the flow's ``synth_stat.txt``), no RAM macro, against 238,846 on the RTL of
``0852136`` (the table of the first step): 56,106 fewer (23 %). The target PASSED: 180,917 cells
and no RAM macro in its report (the floorplanned database; 225,593 before), worst setup slack at 2
ns +63.6 ps at WC (register to register, from the sorter's ``wsel_q`` to the DP queue of stage
index 6, logic depth 44; +205.2 ps before on the same path, depth 41) and +985.4 ps at BC, hold
+80.0 ps (WC) and +37.1 ps (BC), no failing endpoint; 37 min of wall time, 1.27 GB peak
(``/usr/bin/time``). By kind (own cells of each kept module; with the smaller queues and packers
more of them fall below the platform's keep size and are flattened into ``vtm_dp_stage`` than
before, so the stage, its packers and its small queues are one row)::

   kind                                              before     after
   vtm_dp_zf (6)                                     75,367    75,062
   completed-pair queues (5)                         34,508    20,169
   vtm_dp_sort                                       28,585    28,356
   vtm_dp_stage with its packers, slice, size and    75,060    38,774
     DP queues and row setups (dp_stage 21,857,
     dp_pack 20,724, fifo slc 13,132, fifo dp
     12,183, kb_row 7,164 before; dp_stage 32,247,
     the two packers and the DP queue of stage
     index 6 still kept, 2,746 and 3,781, after)
   vtm_dp_nbo with its token queues (6)              16,069    12,758
   vtm_dp_tag (6)                                     4,332     4,331
   last-level slice queue, row setup, unit logic      4,917     3,290
   total                                            238,846   182,740

The ZF completions (75,062, 41 % of the unit) and the sorter (28,356) are unchanged and are now
most of the unit; the queues and packers gave the whole saving.

Checks run
----------

- Lint: ``verilator --lint-only -Wall lint/verilator.vlt -f rtl/vtm.f --top-module <top>`` and
  slang with the Makefile's flags (``SLANG_FLAGS``) for ``vtm_dp_unit`` and ``vtm_llr_unit``;
  Verible format check of every file of the two units and their checkers; the Yosys
  ``read_slang`` elaboration of target ``elab`` (no latch, ``check -assert``) for both tops. All
  clean on the final RTL.
- On the RTL of this page (five-stage ZF with its tap, LLR input register), each lane test by
  its own make target on its fixed seed, both parameter sets (macro-cell K_MAX = 16, 256-QAM,
  IN_DEPTH = 2; test-chip K_MAX = 4, 64-QAM, IN_DEPTH = 1), every bound checker of the lane
  bound: ``make run-tb_lane_<test>`` and ``make run-tb_lane_tc_<test>`` for sizes, streams,
  interval, corners, ties, pressure, latency and dp_hold, all 16 TEST PASSED with 0 scoreboard
  errors (bit-exact against the reference model: tag, LLR bytes, dp_used, relaxed_fills,
  survivor list); every measured interval within its target (largest 4.06 cycles for 4, NT = 3
  16-QAM K = 4, test-chip set); every isolated-vector latency within its target (largest 200
  cycles at 4 x 4 256-QAM K = 16, target 211; 4 x 4 64-QAM K = 4: 92 to 96 of 103). The
  combined ``make run-tb_lane`` (all tests on seed 1) was not run on this RTL.
- A bit-exactness check of the five-stage ZF against the six-stage one it replaces (both in one
  throw-away Verilator bench with random rows, symbols and back-pressure on the output and the
  tap, about 100,000 pairs per row position, real and imaginary rows; not kept as a make
  target): equal outputs, and the tap equal to the output but for the PEDs.
- The latency split above was measured earlier (before the level stage's shorter first-child
  block and before the two-layer LLR block) with a cycle probe bound into a copy of the lane
  test build (``build/rtl-lane-dp/probe2``, not a make target).
- On the RTL of this page for the LLR unit (registered start, take and hand-over; compact
  table; before the survivor paths were stored in 52 bits), the eight lane tests of the
  macro-cell set, ``make run-tb_lane_<test>`` for sizes, streams, interval, corners, ties,
  pressure, latency and dp_hold: all TEST PASSED with 0
  scoreboard errors; every latency of the latency test and every interval of the interval test
  the same, cycle for cycle, as before the change (201 cycles at 4 x 4 256-QAM K = 16, target
  211; 145 at 64-QAM K = 10, target 157). The eight tests of the test-chip set,
  ``make run-tb_lane_tc_<test>``: all TEST PASSED with 0 scoreboard errors; largest interval
  4.03 cycles for 4 (NT = 3 16-QAM K = 4), largest latency 96 cycles (4 x 4 64-QAM K = 4,
  target 103). The combined ``make run-tb_lane`` on seeds 1 and 7 (``TB_LANE_SEED``): TEST
  PASSED, 12,199 vectors each, 0 scoreboard errors.
- With the survivor paths stored in 52 bits (the RTL of this page), all 16 lane tests again
  (``make run-tb_lane_<test>``, ``make run-tb_lane_tc_<test>``): TEST PASSED, 0 scoreboard
  errors (the survivor lists are compared with the model's word for word), latencies and
  intervals of the macro-cell set the same as before; ``make run-tb_lane`` (seed 1): TEST
  PASSED, 12,199 vectors, 0 scoreboard errors.
- Planted bugs, each in a copy of the RTL in the build folder, each run on one test-chip lane
  test: the sign of D inverted in the LLR block's first stage (``run-tb_lane_tc_sizes``: TEST
  FAILED, 1,171 scoreboard errors); the bank's first PED taken from the second entry of the
  start pair (``run-tb_lane_tc_sizes``: TEST FAILED, stopped by ``a_first_path``); the take's
  decision without the fill register's next-cycle room (``run-tb_lane_tc_streams``: TEST
  FAILED, stopped by ``a_fill_take``). Two copies
  were not bugs: without the no-hand-over term in the loops' start decision
  (``run-tb_lane_tc_streams`` passed: the loop of a hand-over in progress is running, so its
  can-start flag already forbids the start) and without the LLR block's room in the fill's
  hand-over decision (``run-tb_lane_tc_pressure`` passed: the survivor queue's three lists
  bound the vectors between the take and the output, which seems to leave the LLR block room
  whenever the fill holds a complete result; not proven). Both terms stay, so that the
  decisions do not rest on those properties of other blocks.
- Synthesis: see section "Synthesis".
- DP unit, on the RTL of sections "Slices" to "Last level and sorter" (three steps; the second is
  the slicer on the ones' complement of L, the third the products in two adds): lint of
  ``vtm_dp_unit``, ``vtm_lane`` and both tops, Verible format check and ``make elab-vtm_dp_unit``,
  clean. A throw-away Verilator bench (not a make target) ran ``vtm_dp_zf`` against the ZF before
  these changes, side by side with the same inputs, for all six row choices at MOD_MAX = 256-QAM
  and 64-QAM: random rows, symbols, PEDs, list framing and back-pressure on the output and the tap,
  a third of the vectors with L on or next to a multiple of d; about 237,000 pairs per row choice
  and seed, equal cycle for cycle on five seeds. Copies with e1's sign broken and with the
  comparison a >= 2j d made strict differ at once (the second only on the values on a threshold).
  The product function of the third step, copied into a throw-away bench, equals c * s for every
  16-bit c and every odd s from -15 to 15 (and 0 for s = 0); a copy with l = -1 taken as +1 does
  not. The same ZF bench with the final ``vtm_dp_zf`` read by Yosys ``read_slang`` (each row
  choice, proc, flatten) and written back as Verilog in its place: equal to the earlier ZF cycle
  for cycle on three seeds, so the synthesis front end reads the new signed and width casts as
  Verilator does.
- Lane tests on each of the three steps, each by its own make target on its fixed seed, both
  parameter sets: all 16 TEST PASSED with 0 scoreboard errors each time, and the runs print
  the same intervals, latencies and hold counts: intervals as above (largest 4.06 cycles for 4,
  NT = 3 16-QAM K = 4, test-chip set; 4 x 4 64-QAM K = 10 streamed at 10.00 cycles); latencies
  4 x 4 64-QAM K = 4 92 to 96 cycles of 103, 4 x 4 64-QAM K = 10 144 of 157, largest 200 at
  4 x 4 256-QAM K = 16, of 211; ``tb_lane_dp_hold`` gives the figures of :doc:`../known-issues`
  again (4 x 4 256-QAM K = 4: 10 of 200 vectors, 11 entries, 6 cycles).
- Planted breaks, each in a copy of ``rtl/lane`` under ``build/dp`` run by ``make
  run-tb_lane_sizes`` with ``TB_LANE_RTL_F`` and ``TB_LANE_BUILD`` pointing at the copy: (1) the
  stage's queue output writes layer ROW's symbol into layer 0 as well (the next stage's
  completion and flag tables ignore it, so the results stay right): the checker's
  ``a_lst_low`` stops the run at stage index 2; (2) the sorter writes path[1]'s symbols at
  path[0]'s DP id: scoreboard errors in the first vector's LLRs, TEST FAILED.

- Second area step (queue depths, packers, row setups, the completions' row copy; sections
  "Queue depths" and "Size of the DP unit"): lint (``make lint-verilator-<top>
  lint-slang-<top>`` for ``vtm_dp_unit``, ``vtm_llr_unit`` and ``vtm_lane``) and the Verible
  format check of the changed files, clean. The 16 lane tests and the combined test on seeds 1
  and 7, on a copy of the RTL with the new depths (before the row copy was removed) with the
  FIFO probe bound: all TEST PASSED with 0 scoreboard errors, and each run's output (every
  interval, latency, hold count and vector count) the same line for line as on the RTL before;
  no queue whose depth changed was full in any run. On the final RTL, each lane test by its own
  make target (``make run-tb_lane_<test>``, ``make run-tb_lane_tc_<test>``) and ``make
  run-tb_lane`` (seed 1): all 17 TEST PASSED, 0 scoreboard errors (12,199 vectors in the combined
  test), every output line the same as on the RTL before; ``make elab-vtm_dp_unit
  elab-vtm_llr_unit`` clean.
- Planted slip, in a copy of ``rtl/lane`` in the build folder run by ``make
  run-tb_lane_tc_sizes`` with ``TB_LANE_RTL_F`` and ``TB_LANE_BUILD`` pointing at it: the
  packers' output drops the symbol of the stage's own row (``path_ext`` of ``vtm_dp_pack``
  restoring layers ROW + 1 .. NT_MAX-1 only): TEST FAILED, 433 scoreboard errors in 318 vectors
  (LLR bytes and counters). No bound checker stopped it: ``a_lst_low`` looks at the layers below
  the row, not at the row's own symbol.
