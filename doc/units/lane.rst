Detection lane: level pipeline and lane top
===========================================

RTL folder: ``rtl/lane``. This page describes the microarchitecture of ``vtm_lane`` (the lane
top) and of its K-Best level stage ``vtm_kb_level`` with the sub-modules ``vtm_kb_row``,
``vtm_kb_fc``, ``vtm_kb_sorter``, ``vtm_kb_nc``, ``vtm_kb_sib`` and ``vtm_kb_dpq``. The
discarded-path unit and the last-level/LLR unit have their own page (:doc:`lane_dp_llr`). What
the lane computes is defined bit for bit in :doc:`../spec/detect`; the types and the interfaces
between the level stages, the DP unit and the LLR unit are in ``rtl/lane/vtm_lane_pkg.sv``
(section "Interfaces").

Structure
---------

::

   dist --> input FIFO --> stage 1 --> stage 2 --> ... --> stage 7 --> vtm_llr_unit --> rob
            (credits)        |            |                  |        (level 8, LLRs,
                             v            v                  v         kill mask)
                            vtm_dp_unit (levels 2 .. 2NT-1) -----------> chosen DPs

The lane has KB_STAGES = 2 NT_MAX - 1 = 7 K-Best level stages; the specification's stage
2 NT_MAX (the last level of every job) is the last-level/LLR unit. Stage ST + 1 (parameter ST =
0 .. 6) always works on complex row ``i = NT_MAX - 1 - floor(ST/2)``: its imaginary row for even
ST, its real row for odd ST. A vector with NT layers is at level ``ST + 1 - 2 (NT_MAX - NT)``
there; below level 1 the stage passes the vector's context through its queue without
processing it. Every vector therefore enters at stage 1 and reaches its entry stage
``2 (NT_MAX - NT) + 1`` only after every earlier vector has passed that stage, and vectors leave
the lane in the order they arrived.

Between two stages run two valid/ready streams: the vector context (``vtm_lane_ctx_t``, one per
vector, sent when the upper stage starts the vector's NC loop, so it always precedes the
vector's paths) and the K-Best paths of the upper level (``vtm_lane_kb_t``, rank 0 first). A
stage forwards R and z without the rows that no later stage reads (they are driven 0, so their
flops disappear in synthesis); the DP unit gets the context as the stage received it.

Lane top (vtm_lane)
-------------------

- Input FIFO of IN_DEPTH entries (``vtm_fifo``). The distributor sends only with a credit, so
  the FIFO never refuses; ``lane_dist_credit_o`` is a registered pulse in the cycle after each
  pop. The entries the specification says the lane ignores (below the diagonal, the imaginary
  part of the diagonal) are zeroed at the FIFO input.
- A lane-local vector number ``vid`` (6 bits, wraps) is given at the FIFO output; every item of
  the level pipeline, the DP unit and the LLR unit carries it, and the bound checkers compare it.
- The seven level stages, ``vtm_dp_unit`` and ``vtm_llr_unit`` are connected as above. The LLR
  unit ORs ``kill_mask_i[tag.ctx]`` into ``tag.killed`` when the vector enters its output
  register and drives ``lane_rob_*``. Its survivor-list output (for the capture unit) is not
  used yet.

Level stage (vtm_kb_level)
--------------------------

Context queue and size changes
   A queue of QD = 4 contexts with three pointers: arrivals, the vector the FC block works on,
   and the head (the next vector to start its NC loop, or to leave when the stage passes it). A
   context is accepted when the queue has room and either the stage is empty (queue empty, NC
   loop idle, DP store empty) or its (NT, constellation, K) equal the stage's current ones: the
   flush between jobs of different sizes. The queue depth covers the contexts between their
   arrival and the start of their loop, K + 8 cycles or so, at one vector every 4 cycles.

Parents and the root
   At level 1 the stage feeds the FC block one parent itself, the root (PED 0, no symbols).
   Otherwise the parents are the upper stage's paths, taken while the FC block works on the
   vector at the queue's FC pointer; the vector ends with the path that has ``last`` set.

Row setup (vtm_kb_row)
   Combinational, from the context at the FC pointer: the row's coefficients Re and Im of
   ``r[i][j]`` for ``i < j < NT`` (others 0), the row's part of ``z[i]``, the multiples
   ``j * d`` for j = 0 .. 15 of the clamped diagonal ``d = max(Re r[i][i], 0)`` (shift-add, two
   adds in series at most) and log2(M) - 1. The FC block samples them with the vector's first
   parent; each pipeline stage keeps its own copy of the part it needs, loaded with that
   vector's first parent, so parents of consecutive vectors can follow each other with no gap.

FC block (vtm_kb_fc), 5 pipeline stages, one parent per cycle
   1. Products ``r * symbol`` by shift-add (the thesis, section 4.4.1, MU block): the sign of
      the symbol goes to the coefficient, then ``c + 2c b0 + 4c b1 + 8c b2``.
   2. ``L = z - sum of the products`` (23 bits, exact).
   3. Slicer and errors side by side: the flags ``t(k) = (L >= 2k d)`` for
      ``|k| < M/2`` (M - 1 compares, no divide; the others forced) form a thermometer because
      d >= 0, so ``c1 = 2k + 1`` is the one place with ``t(k) = 1`` and ``t(k+1) = 0``. In
      parallel the errors ``L - c d`` and ``c d - L`` of every odd c are formed (c d from a
      table of signed odd multiples prepared with the vector); the one-hot c1 selects e1 (its
      sign is the direction), ``|e1|`` and the ``|e|`` of the first four steps on each side:
      above c1 ``c d - L``, below c1 ``L - c d`` (both non-negative there). Then the
      saturation ``min(|e|, 2^15 - 1)`` of c1 and of the first two steps on each side.
   4. Squares (15 x 15 bits) of the saturated ``|e|`` of c1 and of the first two steps on
      each side, and beside them the Schnorr-Euchner order of the next three children
      (``kb_se_pick``: alternate sides, starting toward, and continue on one side when the
      other has left Omega): children 2 and 3 take their squares, child 4 its symbol and
      saturated ``|e|``, and the frontier behind it (per side the next symbol, its ``|e|`` and
      the steps left). The order logic works on the step counters only, so it is not in series
      with the multipliers.
   5. PEDs ``sat(parent PED + (u^2 + 2^9) >> 10, 2^20 - 1)``; the sorter entry.

Keys, not payloads
   The sorter and the NC loop sort keys, never payloads (the architecture's area rule). An
   entry of either list is the sort key ``{PED, parent rank}`` (24 bits) and the number of a
   slot in a payload table; the payload (``vtm_kb_pl_t``: the current child's symbol, the next
   two children with their keys, the child after those, the SE frontier, the parent's PED and
   symbols, 208 bits) is written once into its slot and read only where an entry leaves: the
   sorter's hand-over pair, the NC loop's next head and, at the last announcement, DP_l. The
   compare, insert and select of the lists move 29-bit (sorter) and 28-bit (NC loop) entries;
   no list entry holds arithmetic.

Insertion sorter (vtm_kb_sorter), PE II of the thesis
   One key list of K_MAX + 2 entries sorted by ``{PED, parent rank}``, and a payload table of
   K_MAX + 2 slots. It holds at most two vectors: the older one (A) at the head and, once A is
   complete, the next one (B) behind it. A new first child is compared only with the entries of
   its own vector (all of A is ahead of B), so one compare per entry, a thermometer, and a
   five-way select per position (hold, shift by one or two for the pairs leaving, or the new
   entry), of keys and slot numbers. Its payload goes into the lowest free slot (a priority
   encoder over a free mask, from flops); the slots of the entries leaving at the head are
   freed in the cycle they leave. The list never holds more than K_MAX + 2 entries, so a slot is
   free whenever an entry is accepted, and the input's ready is unchanged. When A is complete
   the NC loop takes it in pairs from the head (entries 0 and 1 per take, their payloads read
   from the table by slot and joined with the keys, so the hand-over port carries the same
   entries as before). The two entries beyond K_MAX let the next vector's first children enter
   in the cycle a full vector starts its hand-over, so there is no bubble at K = K_MAX. The
   specification's reference uses two ping-pong lists; one list with two vectors gives the same
   order with fewer registers.

NC loop (vtm_kb_nc), PE I of the thesis
   A key list of K_MAX entries, one per parent that still has children, sorted by
   ``{PED, parent rank}``; valid entries form a prefix counted by a register. Pair q of the
   hand-over goes into payload slots 2q and 2q + 1 (so each slot has one pair source); a list
   entry carries its slot number. The head's payload is also held in a head register, equal to
   its slot (the checker compares them). It holds the current child's symbol, the next two
   children with their keys (``la[0]``, ``la[1]``: known, pending or none), the child after
   those (symbol and u) and the SE frontier behind it. In every cycle with room at the outputs:

   - the head is announced (path = parent's symbols plus this level's symbol, from the head
     register and the head key, both flops);
   - its replacement is the head's ``la[0]`` (key already known, from the head register), with
     ``la[1]`` moved up, the next child pending and the frontier moved one SE step (one add of
     2d): computed once, on the head register, and written back into the head's slot;
   - the merge places, in one cycle, the keys of list entries 1 .. K_MAX-1, of the replacement
     and of the hand-over pair (pair 0 at the start, pair q in announcement cycle q - 1). The
     list part is sorted and the pair is sorted, so each position needs only the comparisons
     with the three new inputs: the position of a list entry is its index plus the number of
     new inputs ahead of it, that of a new input the number of inputs ahead of it. Each position
     selects among at most seven 28-bit sources. The loop therefore holds only compare, insert
     and select.
   - the new head is list entry 1 or the replacement, never a hand-over entry: pair entry 1
     has pair entry 0 ahead of it, and pair entry 0 of pair q (taken in announcement q - 1,
     q >= 1) has the 2q first children of pairs 0 .. q - 1 ahead of it, of which at most q are
     announced by the end of that cycle. So the head register loads one of two payloads: list
     entry 1's slot (read from the table by a slot number that is a flop, in parallel with the
     compares) or the replacement's (pair entry 0's only at the start); only the choice, one
     compare, waits for the keys, so no table read is in series with the loop.
   - the pending child is started in the sibling unit (``vtm_kb_sib``): the square in the cycle
     of the announcement, the rounding and saturating add in the next cycle, whose result is
     written into the slot the unit was started with (``la[1]`` of that entry, whose ``la[0]``
     was known when it was started) and, when that entry is the head, into the head register
     (the write is applied to the head register's sources, not on the compare path). A slot
     belongs to one parent of the vector, so this is the specification's write by parent
     rank. One unit per loop: at most one child is started per cycle, so at most one entry has
     a child in flight.

   Why two keys ahead: an entry whose parent is announced in consecutive cycles (always the
   case at level 1, where the root is the only parent) needs, in cycle t + 2, the key of a child
   whose computation could start only in cycle t. The sibling unit's two cycles (square, then
   add) finish exactly then; with one key ahead, as in the reference microarchitecture of the
   specification, the square, the add and the insertion would have to fit one cycle. The first
   three children come from the FC block (stage 5 to 7), so the loop never waits.

   The loop stops after K announcements or when nothing is left (no entry behind the head, no
   replacement, no pair to come): fewer than K paths for small constellations and early levels,
   and exhausted parents leave the list. In the cycle of the last announcement no replacement
   is inserted and every pair is in (a vector has n <= k parents, and its last pair, number
   ceil(n/2) - 1, is taken in announcement ceil(n/2) - 2 < k - 1), so the merge is list
   entries 1 .. n-1 in place: DP_l (sorted, at most K - 1) is read from the list and the table
   (the parents' symbols and the current symbols of up to K - 1 slots) and copied into the DP
   store, and pair 0 of the next vector is loaded in the same cycle.

   Pair loading is correct because in announcement cycle q the list holds pairs 0 .. q (2q + 2
   first children) after q announcements, so at least q + 2 of them are unannounced, and their
   keys are at most that of hand-over entry 2q + 1, below every key not yet loaded (the
   specification, section "Reference microarchitecture of a level stage").

DP store (vtm_kb_dpq) and outputs
   The DP store sends DP_l one path per cycle to the DP unit (``lvl_dp_dp``), with the index and
   a last flag; the last announcement of a DP level waits while the store still sends the
   previous list. The announced paths leave through two 2-entry FIFOs (to the next stage and,
   at DP levels, the copy to the DP unit), the DP context through a 1-entry FIFO. An
   announcement bypasses the FIFO to the next stage while that FIFO is empty, so the next
   stage's FC block takes the path in the cycle it is announced (the path comes from the loop's
   head register through one multiplexer). The loop advances only when the path FIFOs have room
   (their registered ready), so no ready input reaches the loop's list enables except
   ``dn_ctx_ready_i`` and ``lvl_dp_ctx_ready_i``, which start a vector: the one-entry DP context
   FIFO takes the next context in the cycle the DP unit takes the previous one, so its ready is
   ``lvl_dp_ctx_ready_i`` through one gate (the DP stage's context ready, an AND of registered
   FIFO readies).

Throughput and latency
----------------------

- NC loop: one path per cycle; a vector every n_l cycles (n_l = min(K, parents x M)), the next
  vector's pair 0 loaded in the cycle of the last announcement. FC block and sorter: one first
  child per cycle. A stage therefore keeps one vector every K cycles, every n_l cycles when
  fewer paths exist, and never needs more than max(K, 4) at any K; the DP unit sets the lane's
  interval for the DP-bound sizes of the specification.
- Latency of a stage, from a vector's last parent to its first path: FC 5 cycles, insertion
  1, hand-over 1; the path reaches the next stage in the cycle of its announcement. From the
  first path of a vector at one level to its first path one level down: K + 6 cycles with K
  parents (the specification's I + 6 per level).

Timing
------

``make syn-lane-level`` synthesizes one stage with the OpenROAD flow scripts, platform asap7,
at 2 ns (``syn/lane/config.mk``, ``syn/lane/constraint.sdc``): ST = 6 (row 0, imaginary part:
the FC block with the most products and the longest paths), K_MAX = 16, 256-QAM, then times the
synthesized netlist at both corners (ideal clock, data pins only, 30% of the period on each
port). The run was made before placement, so wire delays are estimates only.

Run of ``make syn-lane-level`` on the earlier 7-stage FC block (before the latency changes
above; the NC loop, sorter and queue as now): 117,568 cells (14,888 flip-flops), area
15,390 um^2; worst setup slack at the slow corner (WC) +51.6 ps, from ``up_kb_i`` into the FC
block's products (input delay 600 ps); worst register-to-register setup slack at WC +400.7 ps
(the queue's FC pointer through the row multiplexer into the products); fast corner (BC) setup
+691.6 ps; hold +41.3 ps (BC) and +88.9 ps (WC).

Run of ``make syn-lane-level`` on the current level stage (5-stage FC block, output FIFO
bypass; before the last change of the pass condition, which only removes a structural path from
``up_kb_i`` to ``dn_ctx_valid_o`` and was not synthesized again): 120,500 cells (14,541
flip-flops), area 15,755 um^2; worst setup slack at WC +34.1 ps, from ``up_kb_i`` into the FC
block's products (input delay 600 ps; inside the lane this input comes from the upper stage's
NC loop head register through the bypass multiplexer; the lane as a whole was not timed); worst
register-to-register setup slack at WC +435.1 ps (FC stage 3 to 4: squares and the SE order);
BC setup +686.4 ps; hold +44.6 ps (BC) and +96.7 ps (WC). No path fails at either corner, so
no stage needed more pipelining; every NC loop path has at least the +435.1 ps of the worst
register-to-register path.

Run of ``make syn-lane-level`` on the level stage as it is now (with the pass condition above):
121,160 cells, no RAM macro; worst setup slack at WC +144.5 ps, from ``up_kb_i`` into the FC
block's first register (``u_fc.s1_q``, logic depth 28, input delay 600 ps); worst
register-to-register setup slack at WC +535.6 ps (the queue's FC pointer ``q_fc_q`` through the
row multiplexer into ``u_fc.s1_q``, depth 30); BC setup +689.7 ps (``up_ctx_i`` to
``up_ctx_ready_o``, the size comparison); hold +96.7 ps (WC) and +44.6 ps (BC). The stage meets
2 ns at both corners; no RTL change was needed. The whole lane is on :doc:`vtm_lane`, section
"Synthesis of the whole lane".

Checkers
--------

``dv/checkers/vtm_kb_level_chk.sv`` (bound by ``vtm_kb_level_bind.sv``): valid/ready rules on
the stage's seven ports, the queue counts, parents belong to the FC block's vector, a pair
offered for as long as the NC loop's hand-over lasts, ranks 0, 1, 2 ... per vector, the DP store
loaded only when free.
``dv/checkers/vtm_kb_sorter_chk.sv`` (bound to every ``vtm_kb_sorter`` by
``vtm_kb_sorter_bind.sv``, so also to the LLR unit's): valid/ready rules of the first-child
input, the key list strictly sorted within each of its two vectors and never over-full, the
listed entries' slots in range, distinct and exactly the taken ones, a new entry takes one free
slot, a pair taken only while offered, and every entry handed over equal to the entry accepted
with its key (the checker keeps its own copy of each accepted entry by slot).
``dv/checkers/vtm_kb_nc_chk.sv`` (bound to every ``vtm_kb_nc`` by ``vtm_kb_nc_bind.sv``, the
LLR unit's two loops included): the key list strictly sorted, its slots in range and distinct,
the head register equal to the head's slot, no entry with two siblings in flight or a pending
one behind an absent one, at most one entry with a sibling in flight and that one written in
this cycle (in ``la[1]`` unless it is the head), no announcement with a pending sibling, the
merge's positions one-hot and gap-free, the new head list entry 1 or the replacement (never a
hand-over entry, as the head register assumes), every pair in by the last announcement, at most
K announcements, a start only when idle or at the last announcement.
Planted break (a copy of ``rtl/lane`` in the build folder, run with ``TB_LANE_RTL_F``): a sorter
that also frees list entry 1's slot when only one entry leaves fails ``make run-tb_lane_sizes``
on the sorter checker's slot property; with the sorter checker left out of the build
(``TB_LANE_CHK_F``), ``make run-tb_lane_streams`` fails on the scoreboard (3,052 errors in the
survivor list and the LLRs; ``tb_lane_sizes`` and ``tb_lane_ties`` pass with that break). An
NC loop that gives hand-over pair entry 1 the slot of pair entry 0 fails ``make
run-tb_lane_sizes`` and ``make run-tb_lane_streams`` on the NC checker's slot property.
``dv/checkers/vtm_lane_chk.sv`` (bound by ``vtm_lane_bind.sv``): no send into a full input
FIFO, one credit per pop in the following cycle, the credits held by the distributor within
IN_DEPTH, the output's valid/ready rules, every accepted vector leaves exactly once and in
order with its tag, and ``tag.killed`` set only from the input flag or the kill mask.
