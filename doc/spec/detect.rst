Soft-output K-Best detection (bit-true specification)
=====================================================

This chapter is the bit-true definition of what one detection lane (``vtm_lane``) computes for
one vector: the real-valued tree search, the discarded-path (DP) selection, the last-level
expansion, the minimum-PED table and the LLRs, together with the survivor list and the two
per-vector counters. The lane RTL and the reference model (``vtm_model_detect`` in
``dv/model/vtm_model.h``) are both written from it and must agree bit for bit on every legal
input. Sections marked *Reference microarchitecture* describe the structure the lane is built
with and the schedule behind the interval contract; the results never depend on it.

The mathematical reference is the thesis "VLSI Implementation of Digital Signal Processing
Algorithms for MIMO Detection and Channel Pre-Processing" (University of Toronto, 2010), cited
below as "the thesis" by section:

- section 2.1 (real-valued system model, odd-integer symbol grid) and section 2.3 (K-Best tree
  search, the PED recursion);
- section 3.2 (conventional and MKSE soft K-Best and why they are costly);
- section 3.3: 3.3.1 on-demand K-Best, 3.3.2 relevant discarded paths, 3.3.3 last-stage
  on-demand expansion, 3.3.4 relaxed LLR computation, 3.3.5 the complete scheme (its Table 3.4);
- sections 4.2 to 4.5 (the architecture: PE I / PE II, SPE with NBO and TDP, FC block, DP
  sorter, the two minimum-PED table blocks, the LLR block, latency, word lengths);
- Appendix A (first child and Schnorr-Euchner next child) and Appendix B (Level I, Level II,
  sorter, PE I, NC block with the sibling PED computed one step ahead, PE II with the pairwise
  hand-over).

Where this chapter departs from the thesis it says so and why. The four algorithm features of
the requirements are all kept in full: on-demand child expansion feeding a sorter in pairs;
selection of only the relevant discarded paths and their completion by zero forcing (ZF);
expansion of only 2K-1 paths at the last level; and the relaxed LLR rule.

Notation: ``floor`` is rounding toward minus infinity, ``>>`` is an arithmetic right shift
(a floor division by a power of two), ``min``/``max`` are on integers, ``sat(x, X)`` is
``min(x, X)`` for non-negative x. Every quantity is an integer; its Q-format gives the real value
it stands for. "Level" always means a level of the job's tree (1 .. 2NT); "stage" means one of
the lane's 2 NT_MAX hardware level stages.

Inputs of one vector
--------------------

A vector arrives as ``vtm_lane_in_t``: the tag, the detection parameters ``vtm_det_params_t``
(``nt``, ``modu``, ``k``, ``scale``, ``clip``, ``llr_inv``; ``nr`` is not used by the lane), R
(``vtm_rmat_t``) and z (``vtm_zvec_t``).

- R and z are signed 16-bit Q5.10 (``RZ_W`` = 16, ``RZ_FRAC`` = 10), as delivered by the QR
  engine: R complex upper triangular with a real diagonal, already multiplied by the
  constellation's normalisation constant, so that z = R s + w with every real and imaginary part
  of s an odd integer (the thesis, section 2.1).
- The lane reads only: the real part of the diagonal entries r[i][i] and the real and imaginary
  parts of r[i][j] for 0 <= i < j < NT, and z[i] for 0 <= i < NT. Everything else (imaginary part
  of the diagonal, entries below the diagonal, rows and columns at or above NT) is ignored,
  whatever its value.
- Diagonal clamp: the effective diagonal is ``d_i = max(Re r[i][i], 0)``, a 15-bit unsigned
  value 0 .. 32767. The QR engine never delivers a negative diagonal; the clamp (one mux on the
  sign bit) makes every input legal and keeps the Schnorr-Euchner order monotone (below). A zero
  or tiny d_i needs no other special case.
- K = ``k`` (1 .. K_MAX), constellation ``modu``, NT = ``nt`` (1 .. NT_MAX). The lane is never
  given other values (the job manager validates descriptors); the reference model returns -1 for
  them.

Constellation and bit mapping
-----------------------------

m bits per symbol (2, 4, 6, 8 for QPSK, 16-, 64-, 256-QAM), p = m/2 bits per real dimension,
M = 2^p levels per real dimension (2, 4, 8, 16). The real-dimension alphabet is the odd-integer
grid ``Omega = {-(M-1), ..., -3, -1, +1, +3, ..., M-1}``. A symbol value is a 5-bit signed
integer (``SYM_W`` = 5, -15 .. 15).

The mapping is 3GPP TS 38.211, section 5.1 (restated in :doc:`../memory_formats`). On the
odd-integer grid the real part of a symbol is set by the even bits b(0), b(2), ..., b(m-2) and
the imaginary part by the odd bits b(1), b(3), ..., b(m-1). For one real dimension write its p
bits as c(0) .. c(p-1), with

- real part: c(t) = b(2t);
- imaginary part: c(t) = b(2t+1);

then the value is ``x = (1 - 2 c(0)) * f_p(c(1), ..., c(p-1))`` with ``f_1 = 1`` and
``f_q(c1, ..., c(q-1)) = 2^(q-1) - (1 - 2 c1) * f_(q-1)(c2, ..., c(q-1))``. The inverse, used by
every bit table of the lane (a few gates per level, no table RAM):

- c(0) = 1 if x < 0, else 0; a(1) = \|x\|;
- for t = 1 .. p-1: h = 2^(p-t); c(t) = 1 if a(t) > h, else 0; a(t+1) = \|a(t) - h\|.

Per real dimension (value: bits c(0) c(1) ... c(p-1)):

========  =====================================================================================
M         mapping
========  =====================================================================================
2         +1: 0, -1: 1
4         +1: 00, +3: 01, -1: 10, -3: 11
8         +1: 001, +3: 000, +5: 010, +7: 011, -1: 101, -3: 100, -5: 110, -7: 111
16        +1: 0011, +3: 0010, +5: 0000, +7: 0001, +9: 0101, +11: 0100, +13: 0110, +15: 0111;
          a negative value has c(0) = 1 and the same c(1) .. c(3) as its magnitude
========  =====================================================================================

LLR order (``vtm_llr_vec_t``): byte ``l*m + j`` holds the LLR of bit b(j) of layer l, for layers
l = 0 .. NT-1 (layer l is column l of H and element l of z) and j = 0 .. m-1. Bytes at and above
NT*m are driven 0 by the lane (the reference model writes 0 there too); consumers treat them as
don't-care.

Real-valued decomposition and level order
-----------------------------------------

The thesis, section 2.1, equation (2.4), interleaves the real and imaginary parts of each
complex element. With a real diagonal the 2 x 2 diagonal blocks of the real R are diagonal, so
the real R is upper triangular and the real and imaginary rows of one layer do not depend on each
other (the thesis, section 4.3.1). For layer i (0 .. NT-1) with symbol s_i = a_i + j b_i
(a_i, b_i in Omega) and r[i][j] = x_ij + j y_ij the two real rows are:

- imaginary row of layer i, detects b_i::

     L = Im z_i - sum over j = i+1 .. NT-1 of (x_ij * b_j + y_ij * a_j)
     e = L - d_i * b_i

- real row of layer i, detects a_i::

     L = Re z_i - sum over j = i+1 .. NT-1 of (x_ij * a_j - y_ij * b_j)
     e = L - d_i * a_i

L is the interference-cancelled value of the row and e its error for one candidate symbol.

Level order: the tree is searched from the last complex row upward, imaginary row before real
row, as in the thesis (level 1 is real row 2NT, the imaginary part of the last layer). Level
l = 1 .. 2NT detects:

- layer ``i(l) = NT - 1 - floor((l-1)/2)``;
- the imaginary part (b) when l is odd, the real part (a) when l is even.

So for NT = 4: level 1 = Im s_3, 2 = Re s_3, 3 = Im s_2, 4 = Re s_2, 5 = Im s_1, 6 = Re s_1,
7 = Im s_0, 8 = Re s_0. Level l carries the p bits b(1), b(3), ... (odd l) or b(0), b(2), ...
(even l) of layer i(l). A path at level l is the sequence of symbols of levels 1 .. l.

Stages. The lane has 2 NT_MAX level stages, numbered 1 .. 2 NT_MAX. A vector with NT layers
enters at stage ``2 (NT_MAX - NT) + 1`` and skips the stages above it; its level l is processed
by stage ``l + 2 (NT_MAX - NT)``. Because R and z of a smaller job sit in the top-left corner,
stage s always uses the same complex row ``i = NT_MAX - 1 - floor((s-1)/2)`` (its imaginary row
for odd s, its real row for even s) whatever the job's NT: each stage keeps only the entries of
its own row, r[i][i+1 .. NT_MAX-1], d_i and z_i, and masks the columns j >= NT. The last stage
(2 NT_MAX, the real row of layer 0) is the last level of every job and lives in the last-level
and LLR unit.

Word lengths
------------

Qm.n is a number with m integer and n fractional bits, plus a sign bit when it is signed (s): a
16-bit signed Q5.10 code has 1 + 5 + 10 bits, as ``RZ_W`` and ``RZ_FRAC`` say.

=====================  ======  ============  ==================================================
Quantity               Bits    Format        Reason
=====================  ======  ============  ==================================================
r_ij, z_i (in)         16 s    Q5.10         QR engine output (``RZ_W``, ``RZ_FRAC``)
d_i                    15 u    Q5.10         diagonal clamped at 0
symbol                 5 s     integer       odd, -15 .. 15 (256-QAM)
r_ij * symbol          20 s    Q9.10         \|r\| <= 2^15, \|symbol\| <= 15: < 2^19
L                      23 s    Q12.10        \|z\| + 6 * 15 * 2^15 < 2^22: exact, never wraps
slicer threshold       19 u    Q9.10         2k * d_i for k <= 7: <= 14 * 32767 < 2^19
e                      23 s    Q12.10        \|L\| + 15 * 32767 < 2^22: exact
\|e\| saturated        15 u    Q5.10         min(\|e\|, 2^15 - 1)
e squared              30 u    Q10.20        exact square of the 15-bit magnitude
PED increment          20 u    Q10.10        (e^2 + 2^9) >> 10 <= 1048512
PED                    20 u    Q10.10        saturating at PED_MAX = 2^20 - 1
sort key (K-Best)      24 u    {PED, rank}   parent rank 4 bits (K_LIMIT = 16)
sort key (DP)          25 u    {PED, id}     DP id 5 bits (at most 25 DPs, below)
PED difference         21 s    Q10.10        PED1 - PED0
scale                  16 u    Q8.8          descriptor field
scale * \|D\|          36 u    Q18.18        16 x 20 bits (D = PED difference)
LLR                    8 s     integer       -clip .. +clip, clip 1 .. 127
=====================  ======  ============  ==================================================

Rationale for the PED format. The PED is a squared distance in the units of z (Q5.10), kept
with 10 fractional bits: the LSB is 2^-10 of a squared z unit, finer than one LLR step even at the
largest scale (scale < 256, so one LLR step is at least 1/256 of a squared unit). Ten integer bits
reach 1024 squared units: the largest real component of z is 32, so one level's error of 32
units already gives about 1024, and with the clip at most 127 and any scale of 1/8 or more a PED
difference above 1024 clips anyway. The error magnitude is saturated at 32 units (15 bits)
before squaring, so the square is one 15 x 15 multiply; a saturated error gives an increment of
1048512, just below PED_MAX, so saturation of e and of the PED agree. The thesis, section 4.5,
Table 4.4, uses 10-bit (K-Best) and 13-bit (DP) PEDs with 7 fractional bits and an l1 norm in
places (Appendix B.1); this block uses one 20-bit squared-distance format everywhere, as the
architecture requires, so that K-Best paths, DPs and the table compare without conversion.

Level arithmetic
----------------

For one parent path at level l-1 (the root, with PED 0 and no symbols, for l = 1), with row
coefficients of level l as above:

Interference cancellation
   L is computed exactly (23 bits) from z and the parent's symbols of the earlier levels of the
   other layers. Each product r * symbol is a shift-add of r (the thesis, section 4.4.1, MU
   block): \|symbol\| is odd, so ``|symbol| * r = r + (2r, 4r, 8r selected by the bits of
   (|symbol| - 1))`` (at most 4 operands for 15), negated for a negative symbol. No multiplier.
   For the real row of a layer the coefficient of the same layer's imaginary part is 0, so the
   first children of an even level do not depend on the symbol just chosen at the odd level
   above it (the thesis, section 4.3.1); only their PEDs do.

Slicer (first child)
   The first child is the point of Omega nearest to L / d_i, found without division by comparing
   L with the even multiples of d_i (shift-add)::

      c1 = -(M-1) + 2 * #{ k in -(M/2-1) .. (M/2-1) : L >= 2k * d_i }

   M - 1 comparisons (1, 3, 7, 15). A value exactly on a threshold rounds up. The result lies in
   Omega by construction (the Limiter of the thesis, section 4.4.1, is implicit). With d_i = 0
   every threshold is 0: c1 = M-1 for L >= 0, else -(M-1).

Schnorr-Euchner (SE) order of the children
   ``e1 = L - d_i * c1``; the direction is ``dir = +1 if e1 >= 0, else -1``. The children of the
   parent, in SE order (SE index 0 .. M-1), are the candidates::

      c1, c1 + 2 dir, c1 - 2 dir, c1 + 4 dir, c1 - 4 dir, ..., c1 + 2(M-1) dir, c1 - 2(M-1) dir

   with every candidate outside Omega dropped; exactly M remain. Equivalently (the thesis,
   Appendix A, Table A.1): after c1, alternate sides starting with side dir, each side moving
   outward by 2; when one side has passed its bound of Omega, continue on the other side only.
   A parent is exhausted after its M-th child.

Error and PED increment of a child with symbol c
   ``e = L - d_i * c`` (exact, 23 bits; d_i * c by shift-add), ``u = min(|e|, 32767)``,
   ``inc = (u * u + 512) >> 10`` (20 bits), child PED ``= sat(parent PED + inc, PED_MAX)``.

Monotonicity (why the on-demand search is exact). For d_i >= 0, the distances \|e\| along the SE
order never decrease (the thesis, Appendix A), because the first child is the true nearest point
and the zig-zag visits points in order of distance from L / d_i; u, inc and the saturating sum are
non-decreasing functions of \|e\|. Hence the PEDs of one parent's children never decrease along
its SE order. The diagonal clamp keeps this true for every input.

Tie order
---------

One total order decides every comparison of paths in the lane. Paths at level l are ordered by
the key::

   (PED, parent rank, SE index)

compared lexicographically, smaller first: the lower PED first; for equal PEDs the path whose
parent ranks earlier in the K-Best list of level l-1 (rank 0 = first); for the same parent the
child earlier in SE order. At level 1 every path has the root as parent (rank 0). No two
different children of one level have the same key, so the order is total and every result
below is unique.

Hardware cost: every sorter in the level stages compares the 24-bit key ``{PED, parent rank}``
as one unsigned number (PED in the upper 20 bits). Among the entries that a sorter holds at one
time each parent is represented at most once, so the keys it compares are all different and no
comparator ever sees a tie: any correct sorter gives the same order. The SE index never needs a
comparator, because one parent's children enter the sorter one at a time, in SE order, and with
non-decreasing PEDs.

The DP sorter uses the key ``(PED, DP id)`` (below), again all different.

K-Best selection
----------------

Level 1
   The root has M children; the K-Best list K_1 is the first ``n_1 = min(K, M)`` of them in SE
   order (for the root's single parent the key order is the SE order). The thesis, Appendix B.1,
   computes all M children of level 1 at once; that gives the same list.

Levels 2 .. 2NT-1
   Parents are the paths of K_(l-1), ranked 0 .. n_(l-1)-1 in their list order. The children are
   all n_(l-1) * M extensions. K_l is the first ``n_l = min(K, n_(l-1) * M)`` children in key
   order, listed in key order (rank 0 first). Run-time K is the job's ``k``; fewer than K paths
   exist while n_(l-1) * M < K (small constellations, early levels) and then every child is kept.

   On-demand evaluation (the thesis, section 3.3.1, Table 3.3): the first child of each parent
   is evaluated; the smallest current child (by key) is announced as the next path of K_l and is
   replaced by its parent's next child in SE order (nothing if the parent is exhausted); this
   repeats n_l times. Because each parent's sequence is non-decreasing in PED and in SE index,
   this produces exactly the first n_l children in key order.

Level 2NT (last level)
   Expanded on demand to up to 2K-1 paths (section "Last-level and LLR unit").

Discarded paths of a level
   For 2 <= l <= 2NT-1 and ``n_(l-1) * M > K`` (some children were not kept): let p* be the
   parent of the last (K-th) path of K_l. The level's discarded paths DP_l are, for every parent
   other than p* that is not exhausted, its first child in SE order that is not in K_l; DP_l is
   listed in key order. It has at most n_(l-1) - 1 <= K-1 entries. When every child is kept,
   DP_l is empty. This is the list that the NC loop holds behind the K-th announced path in the
   cycle it announces it (the thesis, section 4.4.2: the K-1 discarded paths are sampled in the
   same cycle as the last K-Best path); the next sibling of the K-th path itself is not a
   discarded path.

Reference microarchitecture of a level stage
--------------------------------------------

The thesis, section 4.2 and Appendix B.3 to B.6, builds a level from a PE II block (first
children of the arriving parents, sorted as they arrive) and a PE I block (the NC loop). The
lane's level stage is built the same way:

FC block (first child)
   One parent per cycle, fully pipelined (about 4 cycles): interference cancellation (adder tree
   of shift-add products), slicer (M-1 compares against thresholds computed once per vector),
   e1 and the direction, u, the square, the rounding add and the saturating PED add. It also
   computes the second child in SE order and its PED (the NCSub block of the thesis, Appendix B.5)
   so that every entry enters the NC loop with the key of its child and of its next sibling.

Insertion sorter (PE II)
   Receives one first child per cycle, in parent-rank order, and inserts it into a register list
   sorted by ``{PED, parent rank}``. When the last first child of the vector is in, it hands the
   sorted list to the NC loop in pairs, the two smallest first (pair q = entries 2q and 2q+1 at
   hand-over cycle q), as in the thesis, Appendix B.6 and Fig. B.9. Two lists (ping-pong) let the
   next vector's first children arrive while the NC loop works on the current one.

NC loop (PE I)
   A register list sorted by ``{PED, parent rank}``; its first entry is announced every cycle as
   the next K-Best path (one path per cycle, n_l cycles) and sent to the next stage's FC block;
   the announced entry's next sibling (whose key the entry already carries) is inserted in the
   same cycle; pair q of the hand-over is loaded in cycle q. The loop therefore holds only
   compare, insert and select. The PED of the sibling after that is computed off the loop by a
   two-cycle sibling unit (next SE symbol, e = e_previous -/+ 2 n d_i, u, square, rounding,
   saturating add) and written into the list entry that carries the same parent rank (a broadcast
   write by rank, not through the compare path); it is needed only when that entry is announced,
   at least one cycle later. Exhausted parents leave an invalid entry that sorts after every valid
   one.

   Correctness of the pairwise loading: in cycle q the loop holds pairs 0 .. q (2q + 2 first
   children) and has announced q paths before, so at least q + 2 of those first children are
   still in the list unannounced; their keys are at most that of hand-over entry 2q+1 and below
   every key not yet loaded (and every later child of an unloaded parent). So the announced entry
   is always the global minimum, and the loop output equals the key order above. Loading one
   entry per cycle would not (the thesis, Fig. B.9(b)).

   In the cycle of the n_l-th announcement the entries behind the announced one are DP_l (valid
   flags mark the filled ones); the stage passes them to the DP unit.

Level 1 is the same NC loop with a single parent, the root, whose first child and direction
come from z directly (L = Im z or Re z of layer NT-1).

Discarded-path unit
-------------------

The relevant discarded paths (the thesis, section 3.3.2, and section 4.4.2 to 4.4.5) are chosen
at levels 2 .. 2NT-1 and completed by ZF to full length. For NT = 1 there are none.

Chosen-DP list
   An ordered list of chosen DPs, empty at level 1. Each chosen DP has a DP id: its position in
   the list (0, 1, 2, ...), assigned when it is chosen, levels in ascending order and, within a
   level, in the order of DP_l.

At each level l = 2 .. 2NT-1, in this order:

1. ZF completion. Every DP already in the list (chosen at levels 2 .. l-1, completed to level
   l-1) is extended by its first child at level l: interference cancellation with its own
   symbols, the slicer, the PED increment, the saturating PED add, exactly as for a K-Best first
   child. (For l = 2 the list is empty.)
2. Bit-occurrence table of level l: for each bit of levels 1 .. l (l * p bits) two flags,
   seen-0 and seen-1, all clear; set by the bits of every path of K_l and then by the bits of
   every DP in the list (their symbols at levels 1 .. l).
3. Tagging: the paths of DP_l are examined one after the other, in key order. A path is chosen
   when at least one of its bits (levels 1 .. l) has the value v with seen-v clear; a chosen path
   sets the flags of all its bits and is appended to the list. A path that is not chosen fills no
   void, is not kept and is never looked at again.

After level 2NT-1 the last-level and LLR unit completes every DP in the list at level 2NT in the
same way, which gives each chosen DP its final path and PED.

Bound on the number of chosen DPs
   Let A_l be the list length after level l. A chosen DP fills at least one table entry that was
   void; the paths of K_l descend from the paths of K_(l-1), so an entry void at one level stays
   uncovered by the K-Best paths at every later level, and it stays covered by that DP. So the
   entries first filled by different DPs are different and all lie among the voids of K_l, and
   n_l different paths cover at least l p + ceil(log2 n_l) of the 2 l p entries. Hence::

      A_l <= min( sum over levels j = 2 .. l of |DP_j| , l p - ceil(log2 n_l) )

   with \|DP_j\| <= min(K-1, n_(j-1) - 1) where some children of level j were not kept, else 0.
   The largest bound W over all sizes is 25 (NT = 4, 256-QAM, K = 6 .. 8); a DP id needs 5 bits
   and each stage's DP store needs 25 entries in the macro-cell configuration and 18 in the
   test-chip configuration (K <= 4, up to 64-QAM: W = 18 for NT = 4, 64-QAM, K = 4). No DP is
   ever dropped.

Reference microarchitecture of the DP unit
   Alongside each stage l (2 .. 2NT-1) the DP unit has: two FC blocks for the ZF completions
   (two DPs per cycle), the note-bit-occurrences logic (K-Best paths one per cycle as the NC loop
   announces them, completed DPs two per cycle), and the tag logic that examines one path of DP_l
   per cycle (at most K-1 cycles) with the table fully updated after each (the thesis, section
   4.4.3, Fig. 4.13 and 4.14). A stage holds its DP list in registers (at most W entries, each the
   symbols of levels 1 .. l and the PED). After the last level, the DP sorter (the thesis,
   section 4.4.5) takes the completed DPs two per cycle and delivers them two per cycle in
   ascending ``{PED, DP id}`` order to the relaxed fill. Budget: two ZF completions per stage per
   cycle; a vector whose list is longer than twice the interval holds its stage for
   ceil(A_l / 2) cycles and back-pressures the stages above (interval section).

Last-level and LLR unit
-----------------------

Minimum-PED table
   For each of the NT * m bits (level 1 .. 2NT, bit 0 .. p-1 of the level) and each value v in
   {0, 1}: a PED entry PED_v and a filled flag, all clear at the start of a vector. "Fill" means:
   set the flag and store the PED. The filled flag is separate from the PED, so a saturated PED is
   a valid entry.

Step 1, ZF paths (the thesis, section 3.3.3, step 1; section 4.4.6). Each path of K_(2NT-1)
   (n_(2NT-1) paths) is extended by its first child at level 2NT (the last stage's FC block: the
   same first-child arithmetic). For every bit of levels 1 .. 2NT-1 and value v, PED_v is the
   minimum PED of these ZF paths whose bit equals v (filled if any has it). These are
   comparisons over at most K paths, two per cycle as in the thesis, Fig. 4.18.

Step 2, last-level on-demand expansion (section 3.3.3, step 3; Table 3.4, step 4.4). The last
   level is expanded on demand with parents K_(2NT-1) exactly like a K-Best level, for
   ``E = min(2K-1, n_(2NT-1) * M)`` announcements, in key order. Each announced path fills, for
   each last-level bit, the entry of its value if that entry is still empty. Because the paths
   come in ascending order the first fill is the minimum: no comparison. The first announced
   path is the lowest-PED ZF path, so it fills one half of the last level's entries (step 3.1 of
   the thesis) and the other 2K-2 fill the other half where they can (step 3.2). The last
   level's entries take no values from the ZF paths of step 1 other than through the expansion.

Step 3, relaxed rule (section 3.3.4, Table 3.4, step 5; section 4.4.7). The chosen DPs,
   completed to level 2NT, are taken in ascending ``(PED, DP id)`` order; each fills every entry
   (bits of all levels 1 .. 2NT) of its bit values that is still empty, with its PED, without
   comparing. The hardware takes two DPs per cycle; the earlier one of a pair wins an entry both
   would fill, which equals one at a time.

Counters (``vtm_lane_out_t``, ``DP_CNT_W`` = 8 bits each)
   ``relaxed_fills``: the number of entries filled in step 3. ``dp_used``: the number of chosen
   DPs that filled at least one entry in step 3. Both count every vector, killed or not.
   0 <= dp_used <= relaxed_fills <= NT * m, and dp_used <= A_(2NT-1) <= W.

Step 4, LLR (section 4.4.8, equation (3.2); the thesis computes PED0 - PED1 for the ratio
   P[1]/P[0]; this block keeps the opposite sign so that positive means bit 0). For each bit,
   with S = ``scale`` (unsigned Q8.8) and C = ``clip``:

   - both entries filled: D = PED_1 - PED_0 (21 bits signed, Q10.10);
     ``mag = min((S * |D| + 2^17) >> 18, C)``; LLR = +mag for D > 0, -mag for D < 0, 0 for
     D = 0. The shift by 18 aligns Q8.8 times Q10.10 (18 fractional bits) to an integer LLR; the
     rounding is to nearest with halves away from zero (symmetric, so inverting the sign
     convention never changes a magnitude);
   - only PED_0 filled (no counter-hypothesis for bit 1): LLR = +C;
   - only PED_1 filled: LLR = -C;
   - neither filled cannot occur: the lowest-PED ZF path fills one value of every bit of levels
     1 .. 2NT-1 and the first expanded path one value of every last-level bit.

   Then, when ``llr_inv`` = 1, every LLR is negated (exact: \|LLR\| <= 127). Positive LLR means
   bit 0 is more likely when ``llr_inv`` = 0.

The LLR byte of bit b(j) of layer i goes to byte ``i*m + j``; bit b(j) of layer i is bit
floor(j/2) of level ``2(NT-1-i) + 1`` for odd j (imaginary part) and of level ``2(NT-1-i) + 2``
for even j (real part).

Reference microarchitecture of the last-level unit
   The ZF paths come from the last stage's FC block and insertion sorter (the same as any level);
   step 1 folds them into the table two per cycle. The expansion needs 2K-1 announcements per
   vector but the interval is K cycles, so the unit has two NC loops that take vectors in turn
   (even and odd vectors of the lane), each with up to 2K cycles per vector. The relaxed fill
   follows the DP sorter, and the LLR computation (one 16 x 20 multiply per bit, several bits per
   cycle) follows the table; all of it is feed-forward and pipelined.

Survivor list
-------------

The final survivor list of a vector is the first ``min(K, E)`` paths of the last-level expansion,
in key order (the K-Best list of level 2NT). It is what the capture unit freezes and what
``vtm_model_detect`` returns in ``surv`` (``VTM_SURV_WORDS`` = K_LIMIT * (2 NT_MAX + 1) = 144
32-bit words):

- entry e (0 .. K_LIMIT-1) occupies words ``9e .. 9e+8`` (9 = 2 NT_MAX + 1);
- word ``9e + (l-1)`` for l = 1 .. 2NT: the entry's symbol at level l, a signed odd integer;
  words for l > 2NT are 0;
- word ``9e + 8``: the entry's PED, unsigned Q10.10 (0 .. 2^20 - 1);
- entries e >= min(K, E) are all zero (0 is not a symbol value, so an entry with a zero first
  symbol is empty).

Entry 0 is the hard decision of the detector.

Interval and latency contract (targets)
---------------------------------------

Interval: the lane accepts one vector every I = max(K, 4) cycles (one every K cycles for
4 <= K <= 16, every 4 cycles below), for every size, except when a vector's chosen-DP list is
longer than 2 I at some stage: that vector holds the stage for ceil(A / 2) cycles. The sizes for
which the bound W of section "Discarded-path unit" allows this are the DP-bound combinations;
their worst-case interval is ``max(I, ceil(W / 2))``. Only a vector whose own list is longer
than 2 I stalls; the others of the same size run at I. The DP-bound combinations (all others have
W <= 2 I):

====  ========  ===========  =====  ==============================
NT    constel.  K            W      worst-case interval (cycles)
====  ========  ===========  =====  ==============================
3     64-QAM    4, 5         12     6
3     256-QAM   4            12     6
3     256-QAM   5            16     8
3     256-QAM   6, 7, 8      17     9
4     16-QAM    3, 4         12     6
4     16-QAM    5            11     6
4     64-QAM    3            12     6
4     64-QAM    4 .. 8       18     9
4     256-QAM   3            12     6
4     256-QAM   4            18     9
4     256-QAM   5            24     12
4     256-QAM   6, 7, 8      25     13
4     256-QAM   9, 10, 11    24     12
====  ========  ===========  =====  ==============================

4 x 4 64-QAM at K = 10 (W = 17, 9 cycles of ZF completions) is not DP-bound.

Latency target, from the input FIFO pop to ``lane_rob_valid_o`` with no back-pressure:
``2 NT (I + 6) + (I - 1) + 20`` cycles: I + 6 per level stage (K announcements, about four FC
cycles, insert and hand-over), I - 1 for the 2K-1 expansion of the last level beyond its K
announcements, and 20 for the DP sorter, the relaxed fill, the LLR and the output register. For
NT = 4 and K = 16 that is 211 cycles; the single-vector budget of :doc:`../performance` (about
2 NT (K + 6) + 20) is exceeded by the I - 1 of the expansion, within the 700-cycle total.

Ordering and sizes. The lane delivers vectors in the order it accepted them. A stage accepts a
vector whose (NT, constellation, K) differ from those of the vector it holds only when it is
empty (flush between jobs of different sizes); a vector with NT < NT_MAX is injected at its entry
stage only when every earlier vector has passed that stage. The tag travels unchanged except
``killed``, which the lane ORs with ``kill_mask_i[tag.ctx]`` when the vector enters the output
register; a killed vector is computed like any other (its LLRs and counters are those of this
chapter) and retires normally.

Reference model
---------------

``vtm_model_detect(nt, modu, k, scale, clip, llr_inv, r, z, llr, surv, counts)``
(``dv/model/vtm_model.h``) computes one vector exactly as in this chapter: ``r`` is
VTM_NT_MAX x VTM_NT_MAX complex (row-major, real then imaginary, Q5.10 codes), ``z``
VTM_NT_MAX complex, ``llr`` VTM_LLR_PER_VEC_MAX bytes as ints (memory order, 0 above NT*m),
``surv`` the survivor list above, ``counts`` = {dp_used, relaxed_fills}. It returns -1 when
nt, modu, k, scale or clip is outside its legal range (clip 1 .. 127, scale 0 .. 65535) or a
used R or z entry is outside -32768 .. 32767, and -2 if it finds one of the facts this chapter
proves violated (a Schnorr-Euchner order with a decreasing PED, a bit without any hypothesis).

``vtm_model_detect_raw(nt, modu, k, r, z, ped0, ped1, filled, surv, counts)``
(``dv/model/vtm_model_det.h``) returns the minimum-PED table before the LLR step: per bit, in LLR
memory order, PED_0, PED_1 (Q10.10) and ``filled`` (bit 0: PED_0 filled, bit 1: PED_1 filled).
The checks use it to compare with an exhaustive max-log search where the search keeps every
path.

.. spec status: complete
