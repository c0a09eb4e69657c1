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
stage forwards R and z without the rows that no later stage reads (they are driven 0), and it
stores only what it receives: the queue of stage ST + 1 keeps rows 0 .. i of R and z, packed
without the entries the lane ignores, so the rows that only earlier stages read are held by
no queue below them. The DP unit gets the vector number, NT, the constellation and the stage's
own row (the rest of that context is 0).

Lane top (vtm_lane)
-------------------

- Input FIFO of IN_DEPTH entries (``vtm_fifo``). The distributor sends only with a credit, so
  the FIFO never refuses; ``lane_dist_credit_o`` is a registered pulse in the cycle after each
  pop. The FIFO holds R and z packed (``kb_rz_pack`` of ``vtm_lane_pkg``: per row the real
  diagonal, the entries right of it and z, 384 bits instead of 640), so the entries the
  specification says the lane ignores (below the diagonal, the imaginary part of the diagonal)
  are not stored; they are 0 in the context that enters stage 1.
- A lane-local vector number ``vid`` (6 bits, wraps) is given at the FIFO output; every item of
  the level pipeline, the DP unit and the LLR unit carries it, and the bound checkers compare it.
- The seven level stages, ``vtm_dp_unit`` and ``vtm_llr_unit`` are connected as above. The LLR
  unit ORs ``kill_mask_i[tag.ctx]`` into ``tag.killed`` when the vector enters its output
  register and drives ``lane_rob_*``. Its survivor-list output (for the capture unit) is not
  used yet.

Level stage (vtm_kb_level)
--------------------------

Context queue and size changes
   A queue of QD = 3 contexts with three pointers: arrivals, the vector the FC block works on,
   and the head (the next vector to start its NC loop, or to leave when the stage passes it). A
   context is accepted when the queue has room and either the stage is empty (queue empty, NC
   loop idle, DP store empty) or its (NT, constellation, K) equal the stage's current ones: the
   flush between jobs of different sizes. The queue depth covers the contexts between their
   arrival and the start of their loop, K + 8 cycles or so, at one vector every max(K, 4)
   cycles: three at K <= 4, two above. QD was 4; with 3 the latencies of ``make
   run-tb_lane_latency`` and ``run-tb_lane_tc_latency`` are the same, the intervals of ``make
   run-tb_lane_interval`` at K >= 4 within 0.06 cycles of before, and those below K = 4, where
   the lane ran faster than its target of 4, rose (NT = 1: 2.35 to 2.71 cycles per vector;
   K = 2: up to 3.06; K = 3: up to 3.42), all within the test's bound (max(K, 4) per vector and
   2 cycles of phase over the stream); the test-chip set's (``run-tb_lane_tc_interval``) moved
   the same way; the largest interval over its target is 4.03 cycles for 4 (before 4.06), and
   none of the macro-cell set's is over its target (before 4.03).
   An entry holds the vector number, the tag, the parameters and rows 0 .. i of R and z in the
   packed order of ``kb_rz_pack`` (``kb_rz_bits(i + 1)`` bits: 384 at stages 1 and 2, 336 at
   3 and 4, 256 at 5 and 6, 144 at stage 7), not the whole context: the stage above drives the
   other rows 0 (the bound checker asserts it). The outgoing context takes the prefix of the
   rows the later stages read, the DP context the stage's own row.

Parents and the root
   At level 1 the stage feeds the FC block one parent itself, the root (PED 0, no symbols).
   Otherwise the parents are the upper stage's paths, taken while the FC block works on the
   vector at the queue's FC pointer; the vector ends with the path that has ``last`` set.

Row setup (vtm_kb_row)
   Combinational, from the queue entry at the FC pointer: the row's coefficients Re and Im of
   ``r[i][j]`` for ``i < j < NT`` (others 0), the row's part of ``z[i]``, the clamped diagonal
   ``d = max(Re r[i][i], 0)`` and log2(M) - 1. The multiples ``j * d`` (j = 0 .. 15, shift-add,
   two adds in series at most: ``kb_dmul`` of ``vtm_lane_pkg``) are made by the FC block, once
   per vector; the level stage sets ``DMUL_ALL = 0`` so that the row setup delivers d alone
   (the DP unit's stages, which use the multiples as they come, keep the default). The FC
   pointer stays on a vector until its last parent is in, so the row is valid with every parent
   and the FC block keeps no copy of it at its input (``HOLD_ROW = 0``; the last-level unit,
   whose row comes from a FIFO, uses the block's default ``HOLD_ROW = 1``, which samples the row
   with the first parent). Each FC pipeline stage keeps, for the vector of the parent it holds,
   only what it or a later stage reads (loaded with the vector's first parent, so parents of
   consecutive vectors follow with no gap): stage 1 z, d and the constellation; stage 2 the
   multiples ``j * d`` (made from stage 1's d) and the constellation; stage 3 ``4 d`` and the
   constellation. The FC pipeline can hold parents of three vectors at once (one parent per
   vector at level 1), so one shared row register would stall it.

FC block (vtm_kb_fc), 5 pipeline stages, one parent per cycle
   1. Products ``r * symbol`` by shift-add (the thesis, section 4.4.1, MU block) of the
      coefficient with the symbol's magnitude, ``c + 2c b0 + 4c b1 + 8c b2``; the sign is not
      applied to the coefficient (no negation per product): the stage keeps the product's term
      of L, ``|s| c`` for s < 0 and ``~(|s| c)`` for s > 0, and the number of the s > 0 terms.
   2. ``L = z + sum of the terms + that number`` (= z - sum of the products, 23 bits, exact).
   3. Slicer and errors side by side: the flags ``t(k) = (L >= 2k d)`` for
      ``|k| < M/2`` (M - 1 compares, no divide; the others forced) form a thermometer because
      d >= 0, so ``c1 = 2k + 1`` is the one place with ``t(k) = 1`` and ``t(k+1) = 0``. In
      parallel the error ``L - c d`` of every odd c is formed, one add of a multiple
      ``m = |c| d`` each (no table of negated multiples): ``L - m`` for c > 0, ``L + m`` for
      c < 0; for k < 0 the flag is the sign of ``L + m``. The one-hot c1 selects e1 (its sign is
      the direction) and the errors of the first two steps on each side: below c1 ``L - c d``,
      above c1 its complement ``~(L - c d)`` (= ``c d - L - 1``, the + 1 added where it is
      used). Then the saturation ``min(|e|, 2^15 - 1)`` of c1 and of those four steps.
   4. The Schnorr-Euchner order of the next three children (``kb_se_pick``: alternate sides,
      starting toward, and continue on one side when the other has left Omega), on the step
      counters only; it selects the saturated ``|e|`` of children 2 and 3 among the four steps,
      which are then squared (15 x 15 bits), beside the square of c1's: three squares per
      parent. Child 4 takes its symbol and saturated ``|e|``, and the frontier behind it (per
      side the next symbol, its ``|e|`` and the steps left). The ``|e|`` of steps 3 and 4 on a
      side is that of step 1 or 2 plus ``4 d`` (``|L - c d|`` grows by ``2 d`` per step away
      from c1); a step outside Omega gets a value too, which nothing reads (its side has no
      steps left).
   5. PEDs ``sat(parent PED + (u^2 + 2^9) >> 10, 2^20 - 1)``; the frontier as the entry keeps
      it: each side's ``|e|`` as ``min(|e|, 2^15)``, and child 4 (nx) in place of the next
      symbol of its side (its symbol, its u as the kept ``|e|``, the steps left plus one); the
      sorter entry.

   Each pipeline stage passes on the parent's rank, PED and the symbols of layers
   i .. NT_MAX - 1 only (the lower layers are not decided at this level; the entry gets them
   as 0).

Keys, not payloads
   The sorter and the NC loop sort keys, never payloads (the architecture's area rule). An
   entry of either list is the sort key ``{PED, parent rank}`` (24 bits) and the number of a
   slot in a payload table; the payload (``vtm_kb_pl_t``: the current child's symbol, the next
   two children with their keys, the child after those, the SE frontier, the parent's PED and
   symbols) is written once into its slot. The compare, insert and select of the lists move
   29-bit entries; no list entry holds arithmetic. In the level stage no payload is read by a
   slot number on its way from the sorter to the NC loop or to the DP store: the NC loop's
   table has the sorter's K_MAX + 2 slots and copies a handed-over entry's payload from the
   same slot of the sorter's table (a copy per slot, no multiplexer over the slots), the first
   head's payload comes from a register of the sorter, and DP_l goes to the DP store as list
   entries (key and slot) with a copy of every slot's symbols. What is still read by a slot
   number: list entry 1's payload for the NC loop's head register and, one path per cycle, the
   DP store's symbols. The payload keeps only what the level can read: the frontier's ``|e|``
   as ``min(|e|, 2^15)`` (16 bits instead of 24: only ``u = min(|e|, 2^15 - 1)`` is read and
   ``|e|`` only grows, by 2 d per step, so every later u is the same), and of the parent's
   symbols only those decided above this level (``PSYM_LO``: at stage 7 the 10 bits of layer 0
   are not kept). The child after the two carried ones (nx) has no symbol and u of its own: the
   frontier holds it as the next symbol of its side (the side not preferred next), so its
   symbol and ``u = min(m, 2^15 - 1)`` are read from the frontier, and an SE step advances nx's
   side before the side of the next nx is picked (the FC block delivers the frontier in that
   form: nx's symbol, u and steps left on its side). At stage 7 a payload is 162 bits (208
   before).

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
   the NC loop takes it in pairs from the head (entries 0 and 1 per take). In the level stage
   (``PAIR_PL = 0``) a pair is its keys and slot numbers, and the table is an output, slot by
   slot; the payload of A's head, which the NC loop loads at its start, is a register written
   from the input only: when a new entry of A goes to place 0, and when A leaves (then B's head,
   a second register written when a new entry of B goes to B's first place). The last-level
   unit's sorter (``PAIR_PL = 1``, its banks read the pair's symbols) reads the two payloads by
   slot as before. The two entries beyond K_MAX let the next vector's first children enter in
   the cycle a full vector starts its hand-over, so there is no bubble at K = K_MAX. The
   specification's reference uses two ping-pong lists; one list with two vectors gives the same
   order with fewer registers.

NC loop (vtm_kb_nc), PE I of the thesis
   A key list of K_MAX entries, one per parent that still has children, sorted by
   ``{PED, parent rank}``; valid entries form a prefix counted by a register. In the level stage
   (``SLOT_CP = 1``) a handed-over entry keeps its sorter slot: its payload is copied from that
   slot of the sorter's table into the same slot of the loop's (K_MAX + 2 slots; the sorter
   frees the slot at the take and reuses it at the earliest in the next cycle, and the slots of
   one vector are distinct). In the last-level unit (``SLOT_CP = 0``) pair q goes into slots
   2q and 2q + 1 as before. A list entry carries its slot number. The head's payload is also
   held in a head register, equal to its slot (the checker compares them). It holds the current
   child's symbol, the next two children with their keys (``la[0]``, ``la[1]``: known, pending
   or none), whether a child after those (nx) exists, and the SE frontier, which holds nx. In
   every cycle with room at the outputs:

   - the head is announced (path = parent's symbols plus this level's symbol, from the head
     register and the head key, both flops);
   - its replacement is the head's ``la[0]`` (key already known, from the head register), with
     ``la[1]`` moved up, nx pending (its symbol and u from the frontier) and the frontier moved
     one SE step on nx's side (one add of 2d, saturating at 2^15), then the side of the next nx
     picked: computed once, on the head register, and written back into the head's slot;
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
     compares) or the replacement's (at the start the sorter's register of A's head, or pair
     entry 0's in the last-level unit); only the choice, one compare, waits for the keys, so no
     table read is in series with the loop.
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
   entries 1 .. n-1 in place: DP_l (sorted, at most K - 1) is list entries 1 .. K - 1 (keys and
   slots), copied into the DP store together with the symbols of every slot (the parent's
   symbols with the current child's), and pair 0 of the next vector is loaded in the same
   cycle. Before, the loop read the symbols of K - 1 entries by their slots in that cycle
   (K - 1 read ports over the table).

   Pair loading is correct because in announcement cycle q the list holds pairs 0 .. q (2q + 2
   first children) after q announcements, so at least q + 2 of them are unannounced, and their
   keys are at most that of hand-over entry 2q + 1, below every key not yet loaded (the
   specification, section "Reference microarchitecture of a level stage").

DP store (vtm_kb_dpq) and outputs
   The DP store sends DP_l one path per cycle to the DP unit (``lvl_dp_dp``), with the index and a
   last flag. It keeps DP_l as a shift register of PEDs and slot numbers and a table of the symbols
   of each slot of the NC loop (layers i .. NT_MAX - 1 only: the lower layers are not decided at
   this level), loaded slot by slot at the last announcement; the path leaving is the head entry's
   PED with the symbols read by its slot (one read port, the slot a flop). The last announcement of
   a DP level waits while the store still sends the previous list. The announced paths leave through
   two 2-entry FIFOs (to the next stage and, at DP levels, the copy to the DP unit), the DP context
   through a 1-entry FIFO that holds what the DP unit reads: the level, the vector number, NT, the
   constellation and the stage's row (159 bits at stage 7, instead of the 779 of a whole context;
   stage 1 has no DP level). An announcement bypasses the FIFO to the next stage while that FIFO is
   empty, so the next stage's FC block takes the path in the cycle it is announced (the path comes
   from the loop's head register through one multiplexer). The loop advances only when the path
   FIFOs have room (their registered ready), so no ready input reaches the loop's list enables
   except ``dn_ctx_ready_i`` and ``lvl_dp_ctx_ready_i``, which start a vector: the one-entry DP
   context FIFO takes the next context in the cycle the DP unit takes the previous one, so its ready
   is ``lvl_dp_ctx_ready_i`` through one gate (the DP stage's context ready, an AND of registered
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

Run of ``make syn-lane-level`` on the level stage with payload lists (before the key and slot lists;
with the pass condition above): 121,160 cells, no RAM macro; worst setup slack at WC +144.5 ps, from
``up_kb_i`` into the FC block's first register (``u_fc.s1_q``, logic depth 28, input delay 600 ps);
worst register-to-register setup slack at WC +535.6 ps (the queue's FC pointer ``q_fc_q`` through
the row multiplexer into ``u_fc.s1_q``, depth 30); BC setup +689.7 ps (``up_ctx_i`` to
``up_ctx_ready_o``, the size comparison); hold +96.7 ps (WC) and +44.6 ps (BC). The stage meets 2 ns
at both corners; no RTL change was needed. The whole lane is on :doc:`vtm_lane`, section "Synthesis
of the whole lane". The runs of the key and slot lists are in section "Area breakdown" (79,499 cells
with ``SYN_LANE_HIER=1``; the flat run was not repeated).

Area breakdown
--------------


Where the lane's flip-flops and logic are, before (the RTL of the commit that added the
breakdown targets, ``44cccc0``) and after the changes of this page, at the macro-cell
parameters (K_MAX = 16, 256-QAM, IN_DEPTH = 2). The counts are RTL counts of Yosys before
technology mapping (``dv/scripts/vtm_reg_inventory.py``); the cell counts are in section
"Timing" and on :doc:`vtm_lane`.

- ``make lane-regs LANE_REGS_FLAT=1``: the lane flattened, as the flat synthesis of ``make
  syn-unit UNIT=vtm_lane`` sees it (flip-flops that are constant through the hierarchy are
  removed), flop bits by instance path summed over the seven stages: 186,356 before, 157,746
  after.
- ``make lane-regs``: the same with the hierarchy kept, by module type (flop bits, multiplexer
  bits, summed operator widths).
- ``make lane-level-regs LANE_LEVEL_ST=<st>``: one level stage by submodule.

Flop bits of the flat lane (``make lane-regs LANE_REGS_FLAT=1``), by kind:

=================================================  ==========================  =======  =======
kind                                               where                       before   after
=================================================  ==========================  =======  =======
list registers (entry 232 bits)                    sorters (7 x 18 entries)    26,082   26,082
                                                   NC loops (7 x 15 entries)   29,946   29,945
                                                   LLR unit sorter, two loops  11,824   11,824
context queues (4, now 3 entries per stage)        level stages                22,630   9,783
                                                   lane input FIFO             775      519
first-child blocks (pipeline and row constants)    level stages                15,985   8,005
                                                   LLR unit                    2,474    1,495
DP stores (15 paths of 60, now 30 .. 60 bits)      level stages 2 .. 7         5,068    3,808
path FIFOs (to the next stage, to the DP unit)     level stages                1,684    1,681
ZF completion units                                DP stages, final ZF         11,615   10,845
DP unit FIFOs (slices, lists, DP paths, tokens)    DP stages, final slice      29,707   29,233
DP unit other (occurrence, tags, pack, sort, row)  DP unit                     12,630   8,606
LLR tables and fill                                LLR unit banks, fill        7,793    7,793
LLR unit other (calculation, FIFOs, row)           LLR unit, lane top          8,143    8,127
total                                                                          186,356  157,746
=================================================  ==========================  =======  =======

One level stage by submodule (``make lane-level-regs LANE_LEVEL_ST=6``, stage 7, hierarchy
kept, so rows that the stage above drives 0 count here; flop bits / multiplexer bits):

===============================================  ===============  ===============
submodule                                        before           after
===============================================  ===============  ===============
``vtm_kb_level`` itself (context queue)          3,123 / 7,916    858 / 2,683
``u_fc`` (first-child block)                     2,513 / 5,179    1,298 / 3,315
``u_row`` (row setup)                            0 / 115          0 / 111
``u_sorter``                                     4,190 / 37,764   4,190 / 37,764
``u_nc`` with ``u_sib``                          3,814 / 39,030   3,814 / 39,030
``u_dpq`` (DP store)                             918 / 2,544      918 / 2,544
``u_dpc_fifo`` (DP context)                      783 / 783        163 / 163
``u_kb_fifo``, ``u_dpk_fifo``                    330 / 340        330 / 340
total flop bits                                  15,671           11,571
===============================================  ===============  ===============

Cells of the same stage before, ``make syn-lane-level SYN_LANE_HIER=1`` on the RTL of
``44cccc0`` (hierarchical, keep size 100; the flow's ``synth_stat.txt``): 136,474 cells (15,169
flip-flops), area 17,814 um^2: ``vtm_kb_level`` itself 22,769, ``u_fc`` 25,541, ``u_row``
1,247, ``u_sorter`` 41,604, ``u_nc`` 36,206 (``u_sib`` 1,456 of them), ``u_dpq`` 5,102,
``u_dpc_fifo`` 2,699, ``u_kb_fifo`` and ``u_dpk_fifo`` 653 each; its netlist timed at WC
+94.7 ps setup (``up_kb_i`` into ``u_fc.s1_q``), +252.1 ps register to register (``q_fc_q``
into ``u_fc.s1_q``, depth 35), BC setup +638.8 ps, hold +88.3 ps (WC) and +41.3 ps (BC); 39
minutes, 1.0 GB peak. The same targets on the RTL of this page (``make syn-lane-level``, flat
and with ``SYN_LANE_HIER=1``) and the whole lane (``make syn-unit UNIT=vtm_lane``) were not
run: the synthesis slots were taken by other runs, so there is no cell count or slack after
these changes.

Stage 1 (``LANE_LEVEL_ST=0``): 15,423 -> 11,471 flop bits (queue 3,123 -> 1,578, FC 2,265 ->
1,024, DP store 918 -> 468).

The columns above are measured before the key and slot lists (section "Keys, not payloads")
came in; with them (the same targets on this RTL) the flat lane has 158,880 flop bits: the
sorters 27,590, the NC loops 28,923, the LLR unit's lists 12,472, the rest as in the "after"
column.

The select multiplexers and the per-entry arithmetic sit in the lists (``make lane-regs``,
hierarchy kept, multiplexer bits / summed operator widths over all instances): NC loops
351,090 / 24,264 with payload lists, 146,745 / 24,507 with key and slot lists; sorters
302,112 / 28,592, then 43,736 / 29,968; LLR banks 146,406 / 19,594, DP sort 182,322 / 1,019,
occurrence tables 106,116 / 50,100; the level stages' own logic (queue read multiplexers)
55,412 / 504 before, 28,573 / 498 after; the first-child blocks 39,136 / 19,910 before,
24,161 / 17,776 after; the DP stores 17,808 / 84 before, 12,768 / 84 after.

The test-chip lane (K_MAX = 4, 64-QAM, IN_DEPTH = 1; ``make lane-regs LANE_REGS_FLAT=1
LANE_REGS_TAG=tc LANE_REGS_PARAMS="K_MAX=4 MOD_MAX=vtm_pkg::MOD_QAM64 IN_DEPTH=1"``): 119,873
flop bits before, 95,519 after.

What changed, by kind:

- Context queues: a stage stores R and z packed (``kb_rz_pack``, no entries below the diagonal,
  no imaginary diagonal) and only rows 0 .. i; before, every queue held whole contexts, whose
  zero rows the inventory's optimisation did not remove (flops with an enable and a constant
  input; whether the flow's synthesis removes them was not measured); three entries instead of
  four. The DP context FIFO holds 159 bits at stage 7 instead of 779 (the DP stages' slice
  registers shrink with it, the "DP unit other" line).
- Row constants: the FC block keeps d in stage 1 and makes the multiples once per vector for
  stage 2 (before: the multiples at the input, in stage 1 and in stage 2, with tables of
  thresholds and signed multiples, 2,016 + 2,184 + 1,953 flop bits in the seven stages); stage
  3 keeps 4 d.
- First-child arithmetic (``make lane-level-regs``, stage 7): squares 5 -> 3 (the SE order picks
  the two lookahead children before they are squared), no negation of a coefficient per product
  (6 negations of 20 bits at stage 7), one add per candidate error instead of two (16 of
  24 bits), the one-hot selection of the errors of steps 1 and 2 only (steps 3 and 4 are
  steps 1 and 2 plus 4 d, four adds of 24 bits in stage 4 instead of four 16-way selections of
  24 bits).
- Paths: the DP store and the FC pipeline keep the symbols of layers i .. NT_MAX - 1 only.

The lists are in section "Keys, not payloads"; the DP unit and the LLR unit were not changed
here (:doc:`lane_dp_llr`).

Key and slot lists, second pass (sections "Keys, not payloads", "Insertion sorter", "NC loop"
and "DP store"). Runs of ``make syn-lane-level SYN_LANE_HIER=1`` (hierarchical, keep size 100;
cells per submodule from the flow's ``synth_stat.txt``, sib counted apart from its NC loop) on
three trees:
the key and slot lists (commit ``dc8b713``), the hand-over and DP store by slot with the kept
``|e|`` and parent symbols (``5b2010f``), and nx in the frontier with the sorter's constant
indices (``7225f08``, the RTL of this page; the ``5b2010f`` run was made on that tree before
two casts in ``kb_pl_mask`` and its source formatting, the same logic):

=========================================  ==========  ==========  ==========
submodule                                  dc8b713     5b2010f     7225f08
=========================================  ==========  ==========  ==========
``vtm_kb_level`` itself (queue)            5,721       5,721       5,721
``u_fc``                                   16,567      16,410      17,587
``u_row``                                  464         464         464
``u_sorter``                               34,308      19,743      17,759
``u_nc`` (without ``u_sib``)               46,236      31,591      28,821
``u_sib``                                  1,456       1,566       1,566
``u_dpq``                                  5,102       5,712       5,712
``u_dpc_fifo``, ``u_kb_fifo``,             1,869       1,869       1,869
``u_dpk_fifo``
total                                      111,723     83,076      79,499
flip-flops                                 11,720      11,817      11,018
=========================================  ==========  ==========  ==========

Timing of the same netlists (ideal clock, before placement): WC setup +55.9 / +42.0 / +70.6 ps
(``up_kb_i`` into ``u_fc.s1_q`` in all three), WC register to register +234.4 ps (``u_fc``
stage 3 to 4, depth 37) / +210.0 ps (``u_nc.k_q`` to ``u_sorter.list_q``, the take into the
sorter's list enables, depth 37) / +241.2 ps (``q_fc_q`` into ``u_fc.s1_q``, depth 36); BC setup
+679.4 ps (``lvl_dp_ctx_ready_i`` to ``dn_ctx_valid_o``) and hold +82.0 ps (WC) and +38.6 ps
(BC) in all three. 8, 16 and 16 minutes, at most 0.4 GB. Every stage meets 2 ns at both
corners.

The target is one level stage of about 45,000 cells (the lane's 500,000 cells at the
macro-cell parameters over its seven stages, the DP unit and the last-level unit): missed, at
79,499. What is left: two payload tables of K_MAX + 2 slots (the sorter's and the NC loop's,
162 bits a slot at stage 7, 2,916 flip-flops each), which the throughput needs (the NC loop
works on one vector while the next one's first children come in), their write ports (the NC
loop's slots have three sources: the copy, the replacement and the sibling's PED), the NC loop's
one read port for the head register (162 bits over 18 slots), the merge (16 positions, up to
seven 29-bit sources each) and the FC block (17,587). A payload that keeps a parent's first
child and its error instead of the SE frontier (the later children's symbols and ``|e|`` made
by the one sibling unit from the number of children taken) would save about 40 more bits a
slot; it puts a product ``s * 2 d`` in series with the replacement and was not tried.

Flip-flops of the flat lane (``make lane-regs LANE_REGS_FLAT=1``, by instance path summed over
the seven stages; in the flat netlist the sorter's table is named after the NC loop's input
``tab_i``): sorters 27,590 -> 24,052 (list 3,472, head registers 2,058, table 18,522), NC loops
with the sibling unit 28,923 -> 24,065, DP stores 3,808 -> 4,588; the whole lane 140,570 ->
130,405 (``dc8b713`` -> ``7225f08``). One stage (``make lane-level-regs LANE_LEVEL_ST=6``):
sorter 4,298 -> 3,794 flop bits (multiplexer bits 5,467 -> 2,571), NC loop 4,029 -> 3,594
(16,305 -> 12,300), DP store 918 -> 1,113, FC block 1,298 -> 1,262; the stage 11,949 -> 11,170.

Checkers
--------

``dv/checkers/vtm_kb_level_chk.sv`` (bound by ``vtm_kb_level_bind.sv``): valid/ready rules on
the stage's seven ports, the queue counts, a context taken carries no R or z bits outside the
rows the stage keeps (rows 0 .. i, packed), parents belong to the FC block's vector, a pair
offered for as long as the NC loop's hand-over lasts, ranks 0, 1, 2 ... per vector, the DP store
loaded only when free.
``dv/checkers/vtm_kb_sorter_chk.sv`` (bound to every ``vtm_kb_sorter`` by
``vtm_kb_sorter_bind.sv``, so also to the LLR unit's): valid/ready rules of the first-child
input, the key list strictly sorted within each of its two vectors and never over-full, the
listed entries' slots in range, distinct and exactly the taken ones, a new entry takes one free
slot, a pair taken only while offered, the pair's slots those of list entries 0 and 1, and every
entry handed over equal to the entry accepted with its key (the checker keeps its own copy of
each accepted entry by slot): the pair's payloads with ``PAIR_PL = 1``, else the table slots the
pair names and, at A's first take, the register of A's head payload.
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
Planted slips in copies of the RTL of the hand-over and DP store by slot (``7225f08``; copies in
the build folder, test-chip set, ``TB_LANE_RTL_F`` and ``TB_LANE_BUILD`` pointing at them): an
NC loop that copies a handed-over payload from the next slot of the sorter's table fails
``tb_lane_tc_sizes`` on the NC checker's ``a_head_reg``; a DP store that reads the symbols of
the next entry's slot fails ``tb_lane_tc_sizes`` and ``tb_lane_tc_streams`` on the path
scoreboard (1,252 and 895 path mismatches; the DP store's checker ``vtm_kb_dpq_chk``, added
later, fails the same copy on ``a_out_path``). The
mutation row ``ln01`` (the pair's second slot taken from list entry 0) is killed by
``tb_lane_sizes`` on the sorter checker's ``a_pair_slot``.
``dv/checkers/vtm_lane_chk.sv`` (bound by ``vtm_lane_bind.sv``): no send into a full input
FIFO, one credit per pop in the following cycle, the credits held by the distributor within
IN_DEPTH, the output's valid/ready rules, every accepted vector leaves exactly once and in
order with its tag, and ``tag.killed`` set only from the input flag or the kill mask.

Planted breaks, each in a copy of the lane (``TB_LANE_RTL_F`` and ``TB_LANE_BUILD`` pointing
at it), run with ``make run-tb_lane_tc_streams``: the FC block's first lookahead child on the
away side taking the toward side's saturated ``|e|`` (``u_tw[1]`` for ``u_aw[1]``): TEST FAILED,
652 scoreboard errors in 192 vectors (LLR bytes, survivor PEDs and symbols); every stage
forwarding its own row (``KEEP_ROWS = ROW + 1``, which the function tolerates, the next stage
drops the row): TEST FAILED, the level checker's ``a_ctx_rows`` at stage 7 (context vid 48).
Both copies were of the RTL before the queue of three entries and the path packing.
