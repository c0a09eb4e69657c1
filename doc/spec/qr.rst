QR decomposition by CORDIC (bit-true specification)
===================================================

This chapter is the bit-true definition of what the QR engine (``vtm_qr_engine``) computes for
one tile: the QR decomposition H = Q R of one NR x NT channel matrix, with the tile's y vectors
rotated alongside so that z = Q^H y comes out without Q ever being formed, the output scaling of
R by the constellation normalisation, and the direction record that lets the rotation replay
(``vtm_rot_replay``) apply the same rotations to further y vectors of the group. The QR engine
RTL, the rotation replay RTL and the reference model (``vtm_model_qr`` and ``vtm_model_replay``
in ``dv/model/vtm_model.h``) are written from it and must agree bit for bit on every legal
input. Sections marked *Reference microarchitecture* describe the structure the engine is built
with and the schedule behind the interval and latency targets; the results never depend on it.

The mathematical reference is the thesis "VLSI Implementation of Digital Signal Processing
Algorithms for MIMO Detection and Channel Pre-Processing" (University of Toronto, 2010), cited
below as "the thesis" by section:

- section 2.4 (QR decomposition; section 2.4.2 Givens rotations, vectoring and rotation);
- section 5.3 (conventional 2D CORDIC, equations 5.1 to 5.3; multi-dimensional 4D CORDIC,
  equation 5.6; Householder 3D CORDIC, equation 5.8);
- section 5.4 (the hybrid annihilation scheme: Table 5.1 for 4x4, the generalisation rules of
  section 5.4.2);
- section 5.5 (the engine of four compute stages with operand multiplexer banks, register banks
  and stage controllers, between an input and an output controller);
- section 5.6 (the CORDIC processors: input coarse rotation, output inverse coarse rotation and
  scaling, implicit angle transfer, un-rolled pipelined core stages);
- Appendix C, Table C.1 (the input schedule: H row i, then element i of each y vector).

Where this chapter departs from the thesis it says so and why. The departures, in short: more
micro-rotations per operation (16 for 2D, 17 for Householder 3D, 23 for 4D, against the
thesis's 8) and wider internal words, because after 8 micro-rotations the remaining angle is
up to 2^-7 rad, which puts errors of tens of LSBs of Q5.10 into R and z for the value range of
this block, more than a bit-true reference check against NumPy could bound usefully; the 4D
micro-rotation sequence repeats every third shift, because the 4D CORDIC of equation 5.6 with
one micro-rotation per shift does not converge for every input (residual up to 11 % of the
norm); exact gain compensation constants instead of the thesis's two-digit approximations
(0.625, 0.1875, 0.3125), which leave gain errors of up to 7 %; no clock-phase multiplexing
(section 5.6.2) — every adder is used once per clock.

Notation
--------

Every quantity is an integer; its format (below) gives the real value it stands for.
``abs`` is the absolute value (complex magnitude for a complex number).

``x << k``
   x times 2^k (exact).
``x >> k``
   Arithmetic right shift of a two's complement integer: floor(x / 2^k).
``rs(x, k)``
   Shift with round half up: ``rs(x, 0) = x``; for k >= 1, ``rs(x, k) = (x + 2^(k-1)) >> k``.
   In hardware the added 2^(k-1) is the carry-in of the adder that consumes the shifted term (for
   a subtraction, the carry-in becomes the inverted bit k-1 of x): it costs no adder.
``sgn(x)``
   +1 if x >= 0, -1 if x < 0: the sign bit of x decides, so **sgn(0) = +1**.
``dir(x)``
   The direction bit of an operand: the sign bit of x (1 when x < 0, 0 when x >= 0). A direction
   bit d stands for s = 1 - 2d, i.e. s = sgn(x) of the operand it was taken from.
``sat(x, W)``
   Saturation to the W-bit two's complement range: min(max(x, -2^(W-1)), 2^(W-1) - 1).
``csd(x, K)``
   Multiplication by a canonical-signed-digit constant K = sum over its digits of c_k 2^(-p_k)
   (c_k = +1 or -1), with round half up, exactly::

      P = max p_k
      acc = sum over k of c_k * (x << (P - p_k))       (exact, no bit dropped)
      csd(x, K) = (acc + 2^(P-1)) >> P

   The result has the same fraction as x. The R output stage uses the same sum with a shift of
   P + 5 instead of P (below).

Complex entries are pairs (re, im). Rows and columns count from 0: H[i][j] is receive antenna i,
layer j; y_v[i] is element i of the tile's y vector v (v = 0 .. n-1, n = 1 .. Y_PER_TILE).

Number formats and word lengths
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 12 60

   * - Word
     - Bits
     - Format
     - Use and reason
   * - sample in
     - 16
     - Q4.11
     - H and y from the tile buffer (``vtm_sample_t``, ``SAMPLE_W``, ``SAMPLE_FRAC``).
   * - working word W
     - 22
     - Q6.15
     - Every value held between operations (the thesis's register banks). Four guard fraction
       bits below the input LSB (five below the Q5.10 output LSB) keep the rounding of up to
       seven chained operations per element, each with up to 23 micro-rotations, small against
       the output LSB (the bound below includes it). Six integer bits: the
       largest value any element can reach is the norm of a column part or of a y vector,
       sqrt(4) * sqrt(2) * 16 = 45.25 for full-range Q4.11 input, below 64.
   * - CORDIC word C
     - 24
     - Q8.15
     - Inside the micro-rotations of every processor. The micro-rotations multiply the norm of
       the operand vector by the processor gain before the compensation: at most 3.957 (4D), so
       abs(value) <= 45.25 * 3.957 = 179.1 < 256. The 2D and Householder 3D processors never
       exceed 45.25 * 1.759 = 79.6 and may use 23 bits (Q7.15); the result is the same.
   * - scaling accumulator
     - 43
     - Q8.34
     - ``acc`` of ``csd``: the C word times 2^19 (largest P), exact.
   * - R, z out
     - 16
     - Q5.10
     - To the lanes (``vtm_rz_cplx_t``, ``RZ_W``, ``RZ_FRAC``).

Input conversion: a sample becomes a W word by ``x << 4`` (exact). A W word enters a processor
by sign extension to C (exact).

Overflow. The bound above holds for every input code (all of Q4.11 is legal): every pass
applies a scaled orthogonal transform to vectors whose norm is at most 45.25 (plus rounding of
a few LSBs of W), so **no adder of the micro-rotations overflows its C word and no wrap can
occur**; the micro-rotation adders need no saturation logic. The result of each gain
compensation is saturated to W (``sat(., 22)``); by the same bound this saturation never acts
for any input, and it is kept so that the W registers have a defined range (coverage may exclude
it with this reason). The only saturation that acts is the conversion to Q5.10 at the output
(R and z above 32 - 2^-10 in magnitude, e.g. full-range y of norm up to 45).

Annihilation sequence
---------------------

The engine works on the complex matrix directly; the real-valued decomposition of the thesis
(section 5.4.1, Figure 5.2) is used only in its reduced form: because the modified real-valued
decomposition keeps adjacent real columns symmetric, only the odd real columns are computed and
the even ones follow without computation — in complex terms, one operation rotates the real
and imaginary parts of a complex element together. Two kinds of pass alternate, column by
column (the thesis, Table 5.1):

Im pass of column j (``IM j``)
   For every row i = j .. NR-1 independently: a **2D vectoring** of (Re H[i][j], Im H[i][j])
   makes the element real and non-negative (it annihilates Im H[i][j]); the same rotation is
   applied by **2D rotations** to every other complex element of row i: H[i][k] for
   k = j+1 .. NT-1 and y_v[i] for every y vector v. In complex terms row i is multiplied by
   e^(-j theta_i). The rows are independent, so the thesis runs them in parallel.
Re pass of column j (``RE j``)
   Present when m = NR-1-j >= 1. After ``IM j`` the entries H[j..NR-1][j] are real and
   non-negative. One vectoring of the real vector (H[j][j], H[j+1][j], ..., H[NR-1][j])
   annihilates its last m components at once, with the processor the generalisation rules of
   the thesis, section 5.4.2, give for m elements with a common pivot row j: m = 3 the **4D**
   CORDIC, m = 2 the **Householder 3D** CORDIC, m = 1 the **2D** CORDIC. The same real rotation
   is applied to the real parts and, separately, to the imaginary parts of every later column
   (H[j..NR-1][k], k = j+1 .. NT-1) and of every y vector (y_v[j..NR-1]).

After the last pass, H has become R (rows 0 .. NT-1) and the y vectors have become Q^H y. For
NR = NT the last column has only its Im pass (it makes the last diagonal real). For NR > NT the
Re pass of the last column is present and rows NT .. NR-1 of every y vector hold the component of
y outside the column space of H; they are discarded: **z is the first NT entries of Q^H y**,
which equals Q1^H y for the thin (NR x NT) Q1 of H = Q1 R.

Passes per size
~~~~~~~~~~~~~~~

The sequence is a constant table per (NR, NT), ``QR_PASS_TABLE``; passes run in the order
listed, each pass only after the previous one has produced the elements it reads. "Stage" is
the compute stage of the reference microarchitecture that runs the pass (S1 and S4: 2D
processors; S2: 4D/2D configurable processor; S3: Householder 3D processor). The number of
passes is 2 NT - 1 for NR = NT and 2 NT for NR > NT: fewer passes for smaller NT.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - NR x NT
     - Passes in order: pass (elements annihilated; processor; stage)
   * - 1 x 1
     - IM 0 (Im H00; 2D; S1)
   * - 2 x 1
     - IM 0 (Im H00, Im H10; 2D; S1) - RE 0 (H10; 2D; S4)
   * - 2 x 2
     - IM 0 (Im H00, Im H10; 2D; S1) - RE 0 (H10; 2D; S4) - IM 1 (Im H11; 2D; S4)
   * - 3 x 1
     - IM 0 (Im H00..H20; 2D; S1) - RE 0 (H10, H20; Householder 3D; S3)
   * - 3 x 2
     - IM 0 (Im H00..H20; 2D; S1) - RE 0 (H10, H20; Householder 3D; S3) - IM 1 (Im H11, H21;
       2D; S4) - RE 1 (H21; 2D; S4)
   * - 3 x 3
     - as 3 x 2, then IM 2 (Im H22; 2D; S4)
   * - 4 x 1
     - IM 0 (Im H00..H30; 2D; S1) - RE 0 (H10, H20, H30; 4D; S2)
   * - 4 x 2
     - IM 0 (Im H00..H30; 2D; S1) - RE 0 (H10, H20, H30; 4D; S2) - IM 1 (Im H11..H31; 2D in
       the 4D/2D processor; S2) - RE 1 (H21, H31; Householder 3D; S3)
   * - 4 x 3
     - as 4 x 2, then IM 2 (Im H22, H32; 2D; S4) - RE 2 (H32; 2D; S4)
   * - 4 x 4
     - as 4 x 3, then IM 3 (Im H33; 2D; S4). This is the thesis's Table 5.1, steps 1 to 7.

Rule behind the table (for a table generator or a new size): for j = 0 .. NT-1 the pass
``IM j`` over rows j .. NR-1, then, if m = NR-1-j >= 1, the pass ``RE j`` with the 4D, the
Householder 3D or the 2D CORDIC for m = 3, 2, 1. For NR_MAX = 8 (next release) the Re pass of a
column with m > 3 splits into several vectorings with common pivot row j, largest first (for
m = 5: a 4D vectoring of rows j, j+3, j+4, j+5 — the thesis's Table 5.2 step 2 — then a
Householder 3D vectoring of rows j, j+1, j+2), and the table gains rows; nothing else in this
chapter changes. The bits of each operation depend only on the pass sequence and the processor
type of each vectoring (2D, Householder 3D, 4D), never on the stage that runs it.

Operation counts per tile of n y vectors (one operation = one vectoring or one rotation of one
pair or one real vector): IM j has (NR-j) vectorings and (NR-j)(NT-1-j+n) rotations; RE j has
one vectoring and 2(NT-1-j+n) rotations. For 4 x 4 with n = 4: 81 2D operations (32 of them in
IM 0), 15 4D and 13 Householder 3D operations.

CORDIC processors
-----------------

Each operation is: optional input coarse rotation (vectoring only), the micro-rotations, the
gain compensation, optional output inverse coarse rotation (rotation only), saturation to W.
All micro-rotation arithmetic is on C words with exact integer adds; the update of a
micro-rotation uses the values before it (all outputs are computed from the same inputs).

Implicit angle transfer (the thesis, section 5.6.2). A vectoring produces one set of direction
bits per micro-rotation, taken from its own operands; each rotation of the same pass uses the
vectoring's direction bits for the same micro-rotation instead of computing its own. No angle is
ever computed, stored or converted: there is no angle datapath and no arctangent table. The
direction bits and the coarse-rotation flag of every vectoring form the direction record.

2D processor
~~~~~~~~~~~~

Operands (x, y). 16 micro-rotations n = 0 .. 15 with shift i = n (``CORDIC_2D_ITER`` = 16).
In vectoring, s = sgn(y) (direction bit dir(y)); in rotation, s from the record::

   x' = x + s * rs(y, i)
   y' = y - s * rs(x, i)

This is equation 5.1 of the thesis with D_i = -s. The vectoring converges for any input with
x >= 0 (angle range +-99.9 degrees, more than the +-90 degrees left after the coarse rotation);
the remaining angle is below atan(2^-15). Vectoring keeps x non-decreasing (each step adds
s * rs(y, i) >= 0). Gain A2 = prod (1 + 2^-2i)^(1/2) = 1.646760258.

Input coarse rotation (vectoring in an Im pass only). If x < 0, both operands are negated,
(x, y) := (-x, -y), a rotation by pi, and the coarse flag of the vectoring is 1; otherwise the
flag is 0. The negation is exact in the C word. After it x >= 0, inside the convergence range.

Output inverse coarse rotation (rotation in an Im pass only). If the vectoring's coarse flag is
1, the rotated pair is negated after its gain compensation: (x, y) := (-x, -y), exact in the C
word, then saturated to W. A rotation by -pi and one by +pi are the same negation, so the
rotations of the pass apply exactly the rotation of their vectoring. The negation is at the
output, as in the thesis's Figures 5.5 and 5.6, so that a rotation may enter the processor one
cycle behind its vectoring: the flag is needed only at the output.

The Re-pass 2D vectoring (m = 1) has no coarse rotation and no flag: its operands
(H[j][j], H[j+1][j]) are both non-negative outputs of the Im pass.

Householder 3D processor
~~~~~~~~~~~~~~~~~~~~~~~~

Operands (x1, x2, x3). 17 micro-rotations n = 0 .. 16 with i = n + 1 (``CORDIC_H3_ITER`` =
17). In vectoring, s1 = sgn(x2), s2 = sgn(x3) (direction bits dir(x2), dir(x3)); in rotation,
from the record. With a_k = rs(x_k, i-1) and b_k = rs(x_k, 2i-1)::

   x1' = x1 - b1 + s1 * a2 + s2 * a3
   x2' = x2 - s1 * a1 - s1 * s2 * b3
   x3' = x3 - s2 * a1 - s1 * s2 * b2

This is equation 5.8 of the thesis with D_1 = s1, D_2 = s2, started at i = 1: the thesis's
first iteration (i = 0) multiplies x1 by -1 and the norm by 3; without it, x1 stays
non-negative (x1 - b1 >= 0 for x1 >= 0, every other term of x1' >= 0), the gain is 1.759
instead of 5.27 (one integer bit less), and the convergence range (more than 90 degrees from
the x1 axis) still covers the non-negative octant the operands of a Re pass lie in. Residual
after 17 micro-rotations: below 2^-15 of the norm. Gain A3 = prod (1 + 2^(1-2i)) over
i = 1 .. 17 = 1.758399601. No coarse rotation.

4D processor (the 4D/2D configurable processor in 4D mode)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Operands (x1, x2, x3, x4). 23 micro-rotations (``CORDIC_4D_ITER`` = 23) with the shift
sequence ``CORDIC_4D_SHIFT``::

   n : 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20 21 22
   i : 0 1 1 2 3 4 4 5 6 7  7  8  9 10 10 11 12 13 13 14 15 16 16

(the shifts 0 .. 16, with every shift i where i mod 3 = 1 used twice). In vectoring,
s1 = sgn(x2), s2 = sgn(x3), s3 = sgn(x4) (direction bits dir(x2), dir(x3), dir(x4)); in
rotation, from the record. With r_k = rs(x_k, i)::

   x1' = x1 + s1 * r2 + s2 * r3 + s3 * r4
   x2' = x2 - s1 * r1 - s3 * r3 + s2 * r4
   x3' = x3 - s2 * r1 + s3 * r2 - s1 * r4
   x4' = x4 - s3 * r1 - s2 * r2 + s1 * r3

This is equation 5.6 of the thesis with D_k = -s_k: each micro-rotation is a quaternion
multiplication by (1 + 2^-i u), u of norm sqrt(3), so it is orthogonal up to the factor
(1 + 3 * 2^-2i)^(1/2). With a single pass over the shifts 0 .. 13 (the thesis's scheme) the
vectoring does not converge for every direction: operands with one large and two small
residual components keep a residual of up to 0.11 of the norm, whatever the number of
micro-rotations. Repeating every third shift makes it converge for all directions tried
(several ten thousand, including zero and equal components): residual below 2^-15 of the norm.
x1 stays non-negative in vectoring (every added term s_k * r_(k+1) >= 0). Gain
A4 = prod (1 + 3 * 2^-2i)^(1/2) over the sequence = 3.956213259. No coarse rotation.

In 2D mode the 4D/2D processor performs the 2D operation above (16 micro-rotations, shifts
0 .. 15): the 4D micro-stages n = 2, 6, 10, 14, 18 (the second of a repeated shift) and
n = 21, 22 (shift 16) pass their operands through unchanged; the other 16 micro-stages have the
shifts 0 .. 15 in order. Its bits are those of every other 2D operation.

Gain compensation
~~~~~~~~~~~~~~~~~

After the micro-rotations every output of an operation is multiplied by the compensation
constant of its processor with ``csd`` (round half up, result in the C word with 15 fraction
bits), then (rotation in an Im pass) negated if the coarse flag is 1, then saturated to W. A
vectoring keeps only its first output (x, resp. x1): that output is the new pivot element; the
annihilated components are not compensated or stored — **the annihilated elements are set to
exactly 0**, and so is the imaginary part of the element of an Im pass vectoring. The constants
(``QR_CSD_K2``, ``QR_CSD_K3``, ``QR_CSD_K4``), each with its digits (a digit +p means +2^-p),
its value as an integer over 2^P and its relative error against 1/A:

.. list-table::
   :header-rows: 1
   :widths: 12 16 40 18 14

   * - Constant
     - 1/A
     - Digits
     - Value
     - Rel. error
   * - K2 (2D)
     - 0.6072529351
     - +1 +3 -6 -9 -12 +14 +16
     - 39797 / 2^16
     - +1.8e-6
   * - K3 (Householder 3D)
     - 0.5686989463
     - +1 +4 +7 -9 +11 -13 -15 +18
     - 149081 / 2^18
     - -1.1e-7
   * - K4 (4D)
     - 0.2527669603
     - +2 +8 -10 -13 -15 -17 -19
     - 132523 / 2^19
     - +2.4e-6

The thesis, section 5.6.1, approximates these by 2^-1 + 2^-3, 2^-3 + 2^-4 and 2^-2 + 2^-4; the
digits above make the gain error negligible (below 2^-18 per pass) so that R and z agree with a
floating-point QR to the bound given below.

Rounding and saturation at every stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Stage
     - Rounding
     - Saturation
   * - input sample to W
     - none (exact shift by 4)
     - none
   * - W to C, coarse rotation
     - none (sign extension, exact negation)
     - none (cannot overflow: abs(x) <= 2^21)
   * - each micro-rotation
     - every shifted term ``rs`` (round half up)
     - none: cannot overflow (bound above)
   * - gain compensation
     - ``csd``: one round half up of the exact product
     - ``sat(., 22)`` to W, after the output inverse coarse rotation where there is one (never
       acts)
   * - output inverse coarse rotation
     - none (exact negation in the C word)
     - (the saturation of the row above)
   * - R output stage
     - one round half up of the exact product (below)
     - ``sat(., 16)`` to Q5.10
   * - z output stage
     - ``rs(., 5)`` (round half up)
     - ``sat(., 16)`` to Q5.10

Diagonal and zero columns
~~~~~~~~~~~~~~~~~~~~~~~~~

Complex-to-real handling of the diagonal. The Im pass of column j makes H[j][j] real (its
imaginary part is set to 0) and non-negative (x >= 0 after the coarse rotation; the micro-
rotations do not decrease it; the compensation constant is positive and round half up of a
non-negative number is non-negative). The Re pass of column j rotates only the real parts of
column j (the imaginary parts are 0) and leaves the norm in H[j][j], again non-negative. No
later pass touches row j. So **R[j][j] is real, Im R[j][j] = 0 exactly, and Re R[j][j] >= 0**,
for every input.

Zero or rank-deficient column reaching vectoring. Nothing divides and nothing depends on a
magnitude being non-zero, so these need no special case and produce a defined result:

- A 2D vectoring of (0, 0): coarse flag 0 (0 is not negative); sgn(0) = +1 makes every
  direction bit 0, and x and y stay 0. The pivot element becomes 0 and the other elements of the
  row are rotated by the fixed angle of the all-zero direction word (-99.88 degrees), still a
  rotation: R stays consistent with H (R^H R = H^H H up to rounding) and z with y.
- A Re-pass vectoring of an all-zero real vector: all direction bits 0, the pivot becomes 0,
  the rows j .. NR-1 of the later columns and of y are mixed by the fixed rotation of the
  all-zero direction word.
- A column that is a combination of earlier columns reaches its vectorings with components of a
  few LSBs of W; the vectoring runs as for any operand, R[j][j] is small or 0, and the other
  entries follow. No X (every register is written by the same arithmetic for every input), no
  overflow (bound above). The detector needs no special case for a small or zero diagonal
  (detection chapter, ``spec/detect``).

Output stage
------------

R. For 0 <= i <= k < NT, R[i][k] of the normalised output is computed from the W word w of
the final H[i][k] (real and imaginary part separately) and the constant ``QR_CSD_NORM`` of the
job's constellation::

   acc = sum over the constant's digits of c_k * (w << (P - p_k))
   r   = sat((acc + 2^(P+4)) >> (P + 5), 16)            (Q6.15 times K, to Q5.10)

.. list-table::
   :header-rows: 1
   :widths: 18 16 36 16 14

   * - Constellation
     - Constant
     - Digits
     - Value
     - Rel. error
   * - QPSK (0)
     - 1/sqrt(2)
     - +0 -2 -4 +6 +8 +14 +16
     - 46341 / 2^16
     - +1.1e-6
   * - 16-QAM (1)
     - 1/sqrt(10)
     - +2 +4 +8 -12 +14 +18
     - 82897 / 2^18
     - -2.6e-6
   * - 64-QAM (2)
     - 1/sqrt(42)
     - +3 +5 -9 +17 -20
     - 161799 / 2^20
     - +1.3e-6
   * - 256-QAM (3)
     - 1/sqrt(170)
     - +4 +6 -9 +11 +15 +17 -19
     - 40211 / 2^19
     - -1.3e-6

A ``modu`` above the engine's ``MOD_MAX`` never reaches the engine (the job manager rejects the
descriptor); the engine has the constants up to ``MOD_MAX`` only.

z. For 0 <= i < NT, z_v[i] = sat(rs(w, 5), 16) of the W word w of the final y_v[i] (real and
imaginary part separately). z is not multiplied by the normalisation constant.

Layout. ``vtm_rmat_t`` element [i][k] (first index row i, second index column k) holds R[i][k]
for i <= k < NT; every other element (below the diagonal, row or column >= NT) is 0, and the
imaginary part of every diagonal element is 0. ``vtm_zvec_t`` element [i] holds z_v[i] for
i < NT and 0 for i >= NT. One ``vtm_qr_vec_t`` per y vector v of the tile, in order v = 0 ..
n-1, with ``vec`` = v, ``last`` = (v = n-1), ``hdr`` and ``err`` of the tile, R repeated.

Direction record
----------------

The direction record holds everything the rotation replay needs to apply the tile's rotations
to another y vector: the sizes and, for every vectoring, its direction bits and (Im passes) its
coarse flag. It is defined in ``rtl/qr/vtm_qr_pkg.sv`` (package ``vtm_qr_pkg``, which imports
``vtm_pkg``) exactly as follows; NT_MAX = NR_MAX = 4 gives 554 bits::

   localparam int unsigned CORDIC_2D_ITER = 16;   // micro-rotations of a 2D operation
   localparam int unsigned CORDIC_H3_ITER = 17;   // ... of a Householder 3D operation
   localparam int unsigned CORDIC_4D_ITER = 23;   // ... of a 4D operation
   localparam int unsigned QR_RE_DIRS = 3;        // direction bits per micro-rotation, 4D

   // One 2D vectoring of an Im pass (column j, row i).
   typedef struct packed {
     logic                      coarse;  // 1: input coarse rotation negated the operands
     logic [CORDIC_2D_ITER-1:0] dir;     // dir[n]: direction bit of micro-rotation n
   } vtm_qr_im_dir_t;                    // 17 bits

   // The vectoring of the Re pass of column j.
   typedef struct packed {
     // dir[n][b]: direction bit of operand b+2 (b = 0: x2, 1: x3, 2: x4) in micro-rotation n.
     // 4D: n < 23, b < 3. Householder 3D: n < 17, b < 2. 2D (operand y): n < 16, b = 0.
     logic [CORDIC_4D_ITER-1:0][QR_RE_DIRS-1:0] dir;
   } vtm_qr_re_dir_t;                    // 69 bits

   typedef struct packed {
     logic [NR_W-1:0]                           nr;  // 1 .. NR_MAX
     logic [NT_W-1:0]                           nt;  // 1 .. nr
     vtm_qr_im_dir_t [NT_MAX-1:0][NR_MAX-1:0]   im;  // im[j][i]: IM j, row i (i >= j, i < nr)
     vtm_qr_re_dir_t [NT_MAX-1:0]               re;  // re[j]: RE j (j < nt, nr-1-j >= 1)
   } vtm_dirrec_t;                                    // 554 bits

Every bit that the (nr, nt) of the record does not use (im[j][i] for j >= nt, i < j or
i >= nr; re[j] for absent Re passes; the unused bits of a Householder 3D or 2D re[j]) is 0.

Bit positions (bit 0 = least significant bit of the packed struct): re[j].dir[n][b] at
69 j + 3 n + b; im[j][i].dir[n] at 276 + 17 (4 j + i) + n; im[j][i].coarse at
276 + 17 (4 j + i) + 16; nt at bits 550:548; nr at bits 553:551. The reference model's
``dirrec`` array (``VTM_DIRREC_WORDS`` = 64 words of 32 bits) holds bit b of the struct in bit
b mod 32 of word b / 32 (the DPI-C bit-vector order); words 18 .. 63 and bits 554 and above are
0.

Emission. The engine offers the record of a ``TILE_H`` tile on ``qr_rep_*`` (valid/ready) when
the tile's ``hdr.group_last`` is 0 (further ``TILE_Y`` tiles of the group follow); a tile with
``group_last`` = 1 has no record. Records leave in tile order, each no later than the tile's last
output vector. While a record waits for ``qr_rep_ready_i`` the engine may continue the tile, but
it accepts no first element of a further ``TILE_H`` tile that would need a second record to
wait: this is how a full direction store stalls the engine.

Replay. Applying a record to a y vector (NR samples) means running, in the table's pass order
for the record's (nr, nt), only the y part of every pass: for ``IM j`` and each row i >= j the
2D rotation of y[i] with im[j][i] (micro-rotations with its direction bits, ``csd`` with K2, the
output inverse coarse rotation if its coarse flag is 1, saturation to W); for ``RE j`` the
rotation of the real vector (Re y[j], ..., Re y[nr-1]) and of the imaginary vector (Im y[j],
..., Im y[nr-1]) with re[j] by the pass's processor, ``csd`` with its constant and saturation to
W; then the z output stage. Every y element of a tile is transformed only by the rotations of
its own row pairs — no operation on a y element reads an H element or another y vector — so the
replay result is **bit-exact** with the engine's own result for the same y in the same tile.
The replay has no vectoring, no coarse rotation at the input and no R output.

QR engine schedule contract
---------------------------

Input order (the thesis, Appendix C, Table C.1, generalised): one ``vtm_qr_in_t`` per cycle,
for i = 0 .. NR-1: H[i][0], H[i][1], ..., H[i][NT-1], then y_0[i], y_1[i], ..., y_(n-1)[i]. A
tile has NR * NT + n * NR elements; ``first`` marks H[0][0], ``last`` marks y_(n-1)[NR-1]. The
engine takes its sizes from ``hdr.params`` (nr, nt, modu) and n from ``hdr.nvec`` with the first
element. A tile whose ``err`` flag is set is computed like any other (its samples may hold any
code; every code is legal); ``err`` travels with its output vectors and its record is emitted by
the same rule.

Targets (the requirements' figures; they are design targets, not results, and are measured by
the performance tests):

- Interval: the engine accepts one 4 x 4 H with four y vectors (32 elements) every 40 cycles,
  sustained, and smaller tiles at least as often.
- Latency: from the cycle the first element of a tile is accepted to the cycle the tile's first
  ``vtm_qr_vec_t`` is valid, at most 200 cycles (with ``qr_dist_ready_i`` and ``qr_rep_ready_i``
  high). Smaller NT uses fewer passes and less latency.
- Output: the n vectors of a tile leave on consecutive cycles when ``qr_dist_ready_i`` is high.

Reference microarchitecture
~~~~~~~~~~~~~~~~~~~~~~~~~~~

As in the thesis, section 5.5: an input controller, four compute stages each with an operand
multiplexer bank, a CORDIC processor, a register bank (W words) and a stage controller, and an
output controller with the normalisation scaling. S1: 2D processor; S2: 4D/2D configurable
processor; S3: Householder 3D processor; S4: 2D processor. Every processor accepts one
operation per cycle. Pipeline of a processor: one register stage for the input coarse rotation,
the micro-rotations, two register stages for the ``csd`` adder tree, one for the output inverse
coarse rotation and saturation.

Micro-rotations per register stage, for a 2 ns clock: **at most two micro-rotations are chained
in one register stage**. The 2D processors chain two (each a two-operand carry-propagate add of
23 bits whose add/subtract control is the sign bit of the other operand: about the house rule's
two short adds): 8 register stages for 16 micro-rotations, 12 in all. The 4D/2D and Householder
3D processors chain one (a four-operand sum: one 4:2 compressor level and one carry-propagate
add of 24 bits): 23 and 17 register stages, 27 and 21 in all. The thesis's clock-phase
multiplexing (two micro-rotations per clock through the same adders, section 5.6.2) is not used:
it needs both clock edges and does not suit the standard timing flow.

Implicit angle transfer in the pipeline: the vectoring of a pass enters first; its direction
bits for micro-rotation n are produced in the register stage of n and held in the stage
controller for the rotations of the pass, which follow one per cycle (a rotation needs the bits
of micro-rotation n when it reaches stage n, after the vectoring has left it). The coarse flag
is needed only at the output stage.

Operations per stage for 4 x 4 with four y vectors: S1 32 (IM 0), S2 36 (RE 0: 15 4D; IM 1: 21
2D), S3 13 (RE 1), S4 28 (IM 2, RE 2, IM 3): each at most 40, which gives the interval. A list
schedule of one 4 x 4 tile with four y vectors through these pipelines, each operation issued as
soon as its operands are in a register bank, gives about 181 cycles from the first input
element to the first output vector (about 160 with one y vector); this is an estimate of the
reference schedule, not a measured result.

Quantization bound and the NumPy check
--------------------------------------

The check ``model_qr`` (``dv/model/tests/check_qr.py``) compares the model's R and z with
``numpy.linalg.qr`` in double precision. The floating-point reference for a tile is computed
from the *quantised* inputs (the Q4.11 codes divided by 2^11): H = Q1 R_f (thin QR), z_f = Q1^H y;
the phase of each row is normalised, R_n = D^* R_f and z_n = D^* z_f with
D = diag(R_f[i][i] / abs(R_f[i][i])), so that R_n has a real positive diagonal like the engine's
R; the reference is then C * R_n and z_n (C the constellation constant), clipped to the Q5.10
range. Deviations are measured in LSBs of Q5.10 (2^-10), separately on real and imaginary parts.

Forward bound. For H with every abs(Re), abs(Im) <= 2, condition number cond2(H) <= 8 and
smallest singular value >= 0.25, and y with every real and imaginary part anywhere in the
Q4.11 range:

- **abs(R - C R_n) <= 1.5 LSB** on every real and imaginary part of R;
- **abs(z - clip(z_n)) <= 10 LSB** on every real and imaginary part of z.

These are stated bounds with a margin over what was measured: a run of the check with 6,000
random tiles per size (``--n 6000``: 60,000 tiles, all constellations, 1 to 4 y vectors) gave at
most 0.82 LSB for R (4 x 4) and 6.5 LSB for z (4 x 4); the default run (400 tiles per size)
gives at most 0.72 and 5.0. Half an LSB of the R error is the final rounding to Q5.10. The error
of z grows with abs(y) (up to 45 for full-range y) times the angle error of the vectorings
(about 2^-15), amplified by the conditioning of H; relative to abs(y) it is about 1e-4.

Backward bound (holds for any H in the range, including zero, rank-deficient, identical and
ill-conditioned columns, where the forward comparison is not meaningful because the reference QR
itself is not unique or not stable). For H with every abs(Re), abs(Im) <= 2 and y with every
real and imaginary part <= 8 in magnitude (so that nothing saturates):

- **max abs(R^H R - C^2 H^H H) <= 8 LSB** (entry-wise, complex magnitude, in 2^-10);
- **max abs(R^H z - C H^H y) <= 32 LSB** (entry-wise, complex magnitude, in 2^-10), with z the
  first NT entries. (Since R^H z = R^H Q1^H y = H^H y, this checks z without Q.) Measured in
  the same run: at most 4.3 and 15.1 LSB.

Corner cases the check also runs, with "defined result" meaning: R zero below the diagonal and
outside NT x NT, Im R[i][i] = 0, Re R[i][i] >= 0, z zero at and above NT, every value a legal
16-bit code, and the call returns 0: a zero column (every column position), a rank-deficient H
(one column a combination of the others), two identical columns, tiny entries (a few LSBs of
Q4.11), and full-range entries (where R saturates: every entry of R whose floating-point value
is beyond 32.1 in magnitude must be the saturated code of its sign). The backward bound applies
to all of them except the full-range case.

Replay check: ``vtm_model_replay`` with the record of ``vtm_model_qr`` applied to each of the
tile's own y vectors returns exactly the z of ``vtm_model_qr``, and applied to a further y
exactly the z that ``vtm_model_qr`` gives for that y with the same H.

The NumPy bounds cannot see a deviation far below one LSB (for example a wrong last digit of a
compensation constant). The check therefore also compares the model bit for bit with a second
implementation of this chapter in plain Python (integer arithmetic, constants and sequences
typed from the tables above): R, z and the direction record must be identical.

Reference model
---------------

``vtm_model_qr(nr, nt, modu, h, ny, y, r, z, dirrec)`` computes everything above for one tile:
``h[2 (i nt + k)]`` and ``h[2 (i nt + k) + 1]`` are the Q4.11 codes of Re and Im H[i][k];
``y[2 (v nr + i) + 0/1]`` those of y_v[i]; ``r[2 (4 i + k) + 0/1]`` receives R[i][k] (Q5.10),
``z[2 (4 v + i) + 0/1]`` receives z_v[i] (rows v >= ny are 0), ``dirrec`` the direction record
as above. It returns -1, writing nothing, unless 1 <= nt <= nr <= 4, 0 <= ny <= 4 and
0 <= modu <= 3. ``vtm_model_replay(nr, nt, dirrec, y, z)`` applies a record to one y vector
(``y[2 i + 0/1]``, i < nr) and writes ``z[2 i + 0/1]`` for i < 4 (0 at and above nt); it returns
-1 unless the sizes are legal and equal to the record's nr and nt. Only the low 16 bits of each
input ``int`` are used, as a two's complement code (as the 16-bit sample wires of the engine);
outputs are codes -32768 .. 32767.

Column ordering (next release)
------------------------------

Status: **specified, not built**. The requirements' next release adds "sorted QR with column
ordering". As built, the block refuses the feature's descriptor bit like any other non-zero bit
of descriptor word 13 (chapter "Descriptors and rings", validation rule 9: ST_BAD_DESC, the ring
halts). The reference model has the feature behind a configuration that is off by default
(below), so every result of the sections above and of the model's callers is unchanged. Nothing
in the sections above changes: the ordering only decides which column of H enters the engine as
column p.

Why. The thesis, section 4.1 (the introduction of its chapter on the soft-output K-Best
detector), assumes that a sorted QR decomposition (its reference [31]: Wübben, Böhnke, Kühn and
Kammeyer, "Efficient algorithm for decoding layered space-time codes", Electronics Letters, 2001)
is applied to the channel matrix before its detector. The tree search decides the layers from the
last column upward (tree level 1 is layer NT-1, detection chapter ``spec/detect``, section
"Real-valued decomposition and level order"), and a wrong decision at the first levels, where
only K paths are kept, cannot be repaired later; putting the strongest column last makes the
first decided layer the most reliable one.

Descriptor bit
~~~~~~~~~~~~~~

Word 13 (``RSVD_PREPROC``) bit 0, ``COL_ORDER`` (proposed): 1 = order the columns of every H
group of the job as below; 0 = as today. Bits 31:1 stay reserved (MMSE pre-processing, next
release) and must be 0. As built, rule 9 refuses any non-zero word 13. With the feature built,
rule 9 reads "word 12, bits 31:1 of word 13, or word 15 is not zero", and CONFIG2 bit 8 (proposed,
now reserved and 0) reads 1, so that a driver sets ``COL_ORDER`` only on a block that has it.

Ordering metric
~~~~~~~~~~~~~~~

For column k = 0 .. NT-1 of the group's H, from the 16-bit codes of the memory samples::

   metric_k = sum over i = 0 .. NR-1 of ( abs(Re H[i][k]) + abs(Im H[i][k]) )

Integers, exact: abs of a code is 0 .. 32768 (the code -32768 gives 32768), so the sum is at
most NR_MAX * 65536 = 262,144 for NR_MAX = 4: an unsigned word of SAMPLE_W + log2(NR_MAX) + 1 =
19 bits (20 for NR_MAX = 8). No rounding, no saturation, no multiply.

Why this metric:

- **A fixed order before the decomposition.** The sorted QR of the thesis's reference chooses, at
  each step, the remaining column of smallest norm after the projections of the previous steps.
  That needs the norms of partly reduced columns between passes and a pass sequence that depends
  on the data, against the constant pass table (``QR_PASS_TABLE``) and the fixed schedule behind
  the 40-cycle interval. An order chosen from H before the decomposition keeps the engine, the
  pass table, the direction record and the rotation replay exactly as specified above.
- **No multiply.** The squared Euclidean norm needs the square of every code, 2 NR NT = 32 per
  4 x 4 H: eight 16 x 16-bit multipliers per tile buffer at the write side's beat rate (four
  elements per 128-bit beat); the metric above is additions of magnitudes, accumulated at the
  same rate (hardware plan below).
- **Bit-exact.** Integers and a total order (ties below) leave nothing to rounding or to the
  implementation: the RTL and the model agree on the permutation bit for bit, and through it on
  R, z and the LLRs.

The price: abs(Re h) + abs(Im h) lies between abs(h) and sqrt(2) abs(h), so the metric is a coarse
estimate of the column norm, and two columns of comparable norm may be ordered differently from
their Euclidean norms. Measured by ``make run-model_ord`` (10,000 random 4 x 4 H with i.i.d.
complex Gaussian entries): the metric's order is the order of the Euclidean norms for 55.5 % of
the H; the column detected first is the one of largest norm for 82.3 %, has at least 0.9 of the
largest norm for 96.3 %, and at least 0.671 of it for every H of the run. No error-rate
simulation of the effect on detection has been run.

Order
~~~~~

Position p = 0 .. NT-1 of the ordered H holds column ``perm[p]`` of H; the positions sort the
columns by **ascending metric, equal metrics by ascending column index**. Equivalently, column k
goes to position

   pos_k = number of columns q with metric_q < metric_k, or metric_q = metric_k and q < k,

and ``perm[pos_k] = k``: NT (NT-1) / 2 comparisons, no sort loop. The column of the largest
metric is at position NT-1, the layer of tree levels 1 and 2, detected first; the smallest is at
position 0, detected last.

Effect on R, z and the LLRs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ordered H is H_o[i][p] = H[i][perm[p]] (H_o = H P with the permutation matrix P,
P[perm[p]][p] = 1). Every section above applies to H_o in place of H: R and the direction record
are those of H_o bit for bit, z = Q^H y with the Q of H_o. y is not permuted (its elements belong
to the receive antennas, which the ordering does not touch).

The lane detects the ordered problem as any other: layer p of its tree is layer ``perm[p]`` of the
job; its survivors and its LLR vector are in the ordered layer order; the path counts do not
change meaning. **The LLR bytes in memory stay in the original layer order**: byte
``perm[p] * m + j`` of the vector's LLRs is byte ``p * m + j`` of the detected vector
(j = 0 .. m-1, m bits per symbol); the memory format does not change and software sees no
permutation. The capture unit shows what the lane received and returned (R, z, survivors and
LLRs of the ordered problem), with the permutation beside it (hardware plan).

NT < NT_MAX and NR < NR_MAX. The metric and the order cover columns 0 .. NT-1 and rows
0 .. NR-1 only; ``perm[p] = p`` for p >= NT, and the unused parts of R, z and of the LLR vector
stay 0. For NT = 1 the permutation is the identity and the bit changes no result.

Groups (G > Y_PER_TILE). One permutation per H group, from the group's H (its TILE_H tile). The
group's TILE_Y tiles are replayed with the direction record of H_o (the replay never reads H and
is unchanged), and their LLRs go back to memory order with the same permutation. The groups of a
job may have different permutations; with H_STRIDE = 0 every group has the same. A tile with a
read error is ordered the same way (its vectors are killed). Jobs with and without ``COL_ORDER``
mix freely in the pipelines: the lanes see ordinary R and z and no new parameter, so nothing is
flushed between them.

Reference model and check
~~~~~~~~~~~~~~~~~~~~~~~~~

``vtm_model_col_order(nr, nt, h, metric, perm)`` returns the metrics and ``perm``;
``vtm_model_qr_ord(nr, nt, modu, col_order, h, ny, y, r, z, dirrec, perm)`` is ``vtm_model_qr``
for ``col_order`` 0 (``perm`` the identity) and ``vtm_model_qr`` of H_o for ``col_order`` 1. The
job-level model (``vtm_model_sys.h``) applies the ordering only after
``vtm_sys_col_order_cfg(1)``; ``vtm_sys_init`` turns it off (the block as built: word 13 must be
0). ``vtm_sys_vec_perm`` returns a vector's permutation; ``vtm_sys_vec_detail`` returns R, z and
the survivors of the ordered problem (the lane's view); ``vtm_sys_vec_llr`` and the expected
memory bytes are in the original layer order.

``make run-model_ord`` (``dv/model/tests/check_ord.py``, in the suite, about 8 s) checks: the
metrics and permutations of the model against this section computed in Python, for random,
full-range, tiny and tied H of every size; ``col_order`` 0 against ``vtm_model_qr`` bit for bit;
the ordered R and z bit for bit against ``vtm_model_qr`` of H with its columns permuted in Python,
and within the bounds of the section "Quantization bound and the NumPy check" against
``numpy.linalg.qr`` of the permuted H (forward and backward, also for a replayed y; measured at
most 0.67 LSB for R and 3.7 LSB for z forward, 3.3 and 12.1 LSB backward; with ``--n 400``, ten
times the tiles, 0.67, 4.3, 5.4 and 14.4); through the job-level model with the bit set (every
size, G = 1, 3, 4, 5 and 12, every constellation), each vector's LLR bytes and expected memory
bytes against an unordered detection of the permuted problem put back in the original layer
order in Python, and for noise-free y = H x every LLR sign against the transmitted bit of its
own layer; and the descriptor bit (refused without the configuration,
bits 31:1 refused with it, the same LLRs for word 13 = 0 either way, for NT = 1 and for an H
already in ascending order).

Hardware plan (next release)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*This is a plan for the RTL of the next release: nothing of it is built, and every cell and
cycle figure in it is an estimate, not a measurement.*

Metric accumulation: the tile buffer's write side, per slot.
   The metric must be complete before the read side sends H[0][0] (the input schedule is row by
   row, so H[0][perm[0]] comes first); counting it on the read side would need a pass over H
   before the tile (16 more read cycles per 4 x 4 tile, beyond the 40-cycle interval). The write
   side (``vtm_tb_beat_wr``) already steers each beat lane's element to its slot; per beat lane it
   adds abs(Re) + abs(Im) of the element (two conditional negations of 16 bits and a 17-bit add,
   shared by all slots), the element's column from a constant table of (NT, element index) for
   the H part (no modulo), and per column the sum of the lane terms that belong to it into the
   addressed slot's accumulator (NT_MAX accumulators of 19 bits per slot, cleared with the tile
   command, enabled only for H elements of a ``COL_ORDER`` tile). Estimate per tile buffer: 12
   slots x 76 = 912 flops (test chip: 14 slots, 1,064), about 1,800 to 2,300 cells with their
   enables; the shared arithmetic about 1,500 to 2,000 cells.
Permutation into the engine: the read scheduler.
   When a complete TILE_H slot reaches the head of the order queue, ``vtm_tb_rd_sched`` takes its
   four metrics (a SLOTS:1 multiplexer of 76 bits, about 900 cells), computes the positions
   (6 comparators of 19 bits and the ranks, about 400 cells) and registers ``perm``: one more
   cycle from the last beat to the first element (6 instead of 5 when the QR path is idle). The
   H walk reads slot element i * NT + perm[p] instead of i * NT + p (a 4:1 multiplexer of two
   bits on the column counter). Tile buffer in all: about 4,600 to 5,600 cells, against 19,525
   measured (``make syn-unit UNIT=vtm_tile_buf SYN_UNIT_HIER=1``, second area pass) and the
   budget of 25,000: about 24,100 to 25,100, at the budget. If the RTL does not fit, this section
   can define the metric on abs(code) >> 4 (15-bit sums, 60 flops per slot) before the RTL is
   written; that changes the model and the check, not the plan.
Permutation to the output: a side store of the output reorder.
   The tile buffer pushes ``perm`` (NT_MAX x 2 = 8 bits, the identity for a tile without
   ``COL_ORDER``) into a per-engine FIFO to the distributor, one entry per TILE_H tile in start
   order; the engine delivers its tiles in the order they entered, so the distributor pops it
   with the first vector of each QR-engine tile. The tile buffer starts a TILE_H tile only with a
   free entry (a credit), so the FIFO never back-pressures the engine: depth 16 (the engine holds
   up to 200 / 40 = 5 tiles, the distributor's QR queue up to 24 vectors), sized again from the
   unit tests' largest fill as for the other queues. For a group with TILE_Y tiles the
   distributor keeps ``perm`` beside the group's R at record entry ``hdr.rec`` (REC_DEPTH x 8
   bits per engine, flops). When it allocates a vector's reorder slot (the low bits of ``seq``) it
   writes ``perm`` into a side store of REORDER_DEPTH x 8 bits (``vtm_ram_1r1w``: 1,024 bits on the
   macro cell, 128 on the test chip), so **the lanes carry nothing new**. The output reorder reads
   the side store at the slot it reads from its RAM, in the same cycle, and moves the LLR bytes
   before its output FIFO: byte perm[p] * m + j from byte p * m + j, as three levels of 4:1
   multiplexers on the 256-bit vector (expand by m to layer-aligned groups of MBITS_MAX bytes,
   select the layer, compact by m). Estimates: distributor about 1,000 cells (FIFOs and the
   per-entry copies of both engines; 35,127 measured, budget 40,000); output reorder about 2,500
   to 3,000 cells for the side store in flops (below the 4,096-bit macro limit) and about 2,300
   for the byte network (7,925 measured, no budget row). Not chosen: the permutation in the
   lane's LLR unit (its byte index i * m + j with perm[i] for i), which is cheap there but needs
   the permutation carried through each lane's tag pipeline in four lanes and changes the
   block's hardest unit.
Job manager, registers, debug.
   Rule 9 with bit 0 allowed, one bit in the job context and in the tile command, CONFIG2 bit 8;
   the capture unit keeps the permutation of the captured vector (8 flops, taken from the
   distributor with the vector) in CAP_PARAMS bits 31:24 (NT_MAX = 4; a register of its own for
   NT_MAX = 8). About 100 cells.
Package ``rtl/pkg/vtm_pkg.sv``.
   New: ``COL_METRIC_W`` = SAMPLE_W + $clog2(NR_MAX) + 1, ``NT_IDX_W`` = $clog2(NT_MAX), a
   ``DESC_COL_ORDER_BIT`` = 0 of word 13, ``vtm_col_perm_t`` (``logic [NT_MAX-1:0][NT_IDX_W-1:0]``,
   element p = column of H at position p) and ``vtm_rob_perm_wr_t`` (reorder slot and
   ``vtm_col_perm_t``, distributor to reorder). Changed: ``vtm_tile_cmd_t`` gains ``col_order``,
   the comment of ``DW_RSVD_PREPROC``. Unchanged: ``vtm_tile_hdr_t`` (so the QR engine and the
   rotation replay are untouched), ``vtm_det_params_t``, ``vtm_vec_tag_t``, ``vtm_lane_in_t``,
   ``vtm_lane_out_t`` and ``vtm_wr_vec_t`` (memory order after the reorder).
Cost against the architecture's budgets.
   Area: about 2 x 5,100 (tile buffers) + 1,000 + 5,300 + 100, about 16,600 cells for the macro
   cell, 0.3 % of the 6.15 million cells of ``make synth`` run 5; the tile buffer is the one unit
   that reaches its budget row. Latency: +1 cycle in the tile buffer for a TILE_H tile on an idle
   QR path, 0 in the engine (the 200-cycle H-in to R-out figure starts at the engine's input), 0
   in the replay and the distributor, 0 or +1 in the reorder (+1 if the byte network needs its
   own register stage; the unit's worst WC setup slack is +446.8 ps in ``make syn-unit``): +1 to
   +2 cycles of the 700-cycle single-vector budget (``make run-top_latency`` measured 602 at
   worst). Throughput: unchanged (the metric is accumulated at beat rate beside the writes; the
   40-cycle interval and one vector every K cycles per lane stay).
Verification plan.
   The tile buffer's tests with ``COL_ORDER`` tiles (read order and ``perm`` against
   ``vtm_model_col_order``), the reorder's tests with the side store, top-level tests with
   ``vtm_sys_col_order_cfg(1)`` and random ``COL_ORDER`` jobs (the LLR check is unchanged: the
   model's bytes are in memory order), a test that the block as built refuses word 13 bit 0 (the
   top-level bad-descriptor stimulus sets bit 31 only), and mutants on the new lines.

.. spec status: complete
