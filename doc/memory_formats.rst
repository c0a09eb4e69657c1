Memory formats
==============

All data in memory is little endian. The block reads H and y and writes LLRs and status words;
the descriptor layout is in :doc:`descriptor`.

Complex samples (H and y)
-------------------------

A complex sample is one 32-bit word (``vtm_sample_t``):

=====  =========================================================
Bits   Content
=====  =========================================================
15:0   real part, two's complement Q4.11 (bytes 0 and 1)
31:16  imaginary part, two's complement Q4.11 (bytes 2 and 3)
=====  =========================================================

Q4.11 is a signed 16-bit number with 11 fractional bits: value = code / 2048, range -16.0 to
16.0 - 2^-11, resolution 2^-11 (about 4.9e-4). Every code is legal.

Units. H and y are in natural units: the transmitted symbols are constellation points of unit
average power, as in 3GPP TS 38.211, section 5.1, so that y = H x + n holds with x taken directly
from those constellations. The block does not need the noise variance or any per-job gain; the
producer of H and y scales both by the same factor if needed.

Rationale.

- The thesis, section 5.5, uses 16-bit two's complement numbers with 11 fractional bits at the
  input, output and inside the QR decomposition core, chosen by bit-true simulation for minimum
  BER loss; the block keeps that word length and fraction, so the algorithm's quantisation
  results apply.
- The largest real or imaginary component of a unit-average-power constellation is
  15 / sqrt(170), about 1.15 (256-QAM). Four integer bits leave a factor of more than 10 of
  headroom for channel gain, the sum over up to four layers and noise.
- The smallest distance between 256-QAM levels, 2 / sqrt(170) (about 0.153), is more than 300
  least significant bits, so quantisation of y is far below the decision distance.

Channel matrices H
------------------

For group g (g = 0, 1, ...), H is NR x NT samples, row-major and compact: the sample of row i
(receive antenna i) and column j (layer j) is at::

   H_BASE + g * H_STRIDE + 4 * (i * NT + j)

Vector v uses group floor(v / G). The block finds each group's address by adding H_STRIDE once per
group; it does not multiply or divide. H_STRIDE may be 0 or any multiple of 4, and may be smaller
than NR * NT * 4 (groups then overlap).

Received vectors y
------------------

Vector v (v = 0 .. V-1) is NR samples, compact: element i is at::

   Y_BASE + v * Y_STRIDE + 4 * i

When Y_STRIDE equals NR * 4 the vectors of a tile are read as one run; any other multiple of 4 is
legal and reads each vector separately.

Alignment
---------

H_BASE, Y_BASE, H_STRIDE and Y_STRIDE are multiples of 4 bytes (one sample). They need not be
aligned to the AXI data width or to a 64-byte boundary: the read DMA reads from the aligned-down
address and discards the lanes that do not belong to the fetch. A descriptor that violates the
multiple-of-4 rule is rejected with ST_BAD_DESC. LLR_BASE may be any byte address. Ring bases are
64-byte aligned (the low six bits of BASE_LO are not stored).

R and z (inside the block)
--------------------------

R and z pass from the QR engine to the lanes as signed 16-bit Q5.10 numbers (``vtm_rz_cplx_t``,
value = code / 1024, range -32.0 to 32.0 - 2^-10). They never appear in memory; the format is
given here because the reference model and the capture registers (when built) use it.

- R is upper triangular with a real, non-negative diagonal. The diagonal entry r_jj is the norm of
  a column part of up to NR samples, which can exceed the largest sample by sqrt(NR) = 2 for
  NR = 4: one integer bit more than Q4.11. The same bound holds for z = Q^H y, because Q is
  unitary. The QR engine gives up one fractional bit for it.
- The QR engine's output stage multiplies R by the normalisation constant of the job's
  constellation: 1/sqrt(2) (QPSK), 1/sqrt(10) (16-QAM), 1/sqrt(42) (64-QAM), 1/sqrt(170)
  (256-QAM). z is not scaled. Then z = R' s + n', where every real and imaginary part of s is an
  odd integer (+-1, +-3, ...), the integer grid of the thesis, section 2.1, on which the detector
  works without division.
- Rounding and saturation of R and z are specified in the QR chapter (``spec/qr``).

LLRs
----

Each LLR is one byte, two's complement. The job's clip C (1 .. 127) bounds it: every LLR is in
-C .. +C, so the value -128 never occurs and the sign inversion below is exact. The LLR scale is
unsigned Q8.8. The LLR computation, its rounding and the value of a bit without a
counter-hypothesis (the clip value of its sign) are specified in the detection chapter
(``spec/detect``).

Sign convention
   With CTRL.LLR_INV = 0, a positive LLR means bit 0 is more likely (the LLR is the minimum PED
   with the bit equal to 1 minus the minimum PED with the bit equal to 0, scaled). With
   CTRL.LLR_INV = 1 every LLR is negated: a positive LLR means bit 1 is more likely. The bit is
   sampled per job when the job starts in its ring's tile generator.

Order
   Vector v's LLRs are NT * m consecutive bytes, m the bits per symbol (2, 4, 6, 8 for QPSK,
   16-QAM, 64-QAM, 256-QAM), starting at::

      LLR_BASE + v * NT * m

   Vectors are packed without gaps and without padding to a beat. Within a vector the order is
   layer-major, then bit: byte l * m + j holds the LLR of bit b(j) of layer l, for
   l = 0 .. NT-1 and j = 0 .. m-1. Layer l is column l of H (element l of x). Bit b(j) is the
   bit of index j in the group of m bits (pair, quadruplet, sextuplet or
   octuplet) that 3GPP TS 38.211, section 5.1, maps to one symbol.

Bit mapping (3GPP TS 38.211, section 5.1)
   The mappings, with b(j) in {0, 1} and d the complex symbol of unit average power:

   - QPSK: d = ((1 - 2 b(0)) + i (1 - 2 b(1))) / sqrt(2)
   - 16-QAM: d = ((1 - 2 b(0)) (2 - (1 - 2 b(2))) + i (1 - 2 b(1)) (2 - (1 - 2 b(3)))) / sqrt(10)
   - 64-QAM: d = ((1 - 2 b(0)) (4 - (1 - 2 b(2)) (2 - (1 - 2 b(4))))
     + i (1 - 2 b(1)) (4 - (1 - 2 b(3)) (2 - (1 - 2 b(5))))) / sqrt(42)
   - 256-QAM: d = ((1 - 2 b(0)) (8 - (1 - 2 b(2)) (4 - (1 - 2 b(4)) (2 - (1 - 2 b(6)))))
     + i (1 - 2 b(1)) (8 - (1 - 2 b(3)) (4 - (1 - 2 b(5)) (2 - (1 - 2 b(7)))))) / sqrt(170)

   The even-numbered bits set the real part and the odd-numbered bits the imaginary part, and each
   is Gray coded along its axis. On the real-valued tree each level therefore carries m/2 bits of
   one layer.

Example
   4 x 4 64-QAM: m = 6, 24 bytes per vector; vector v's LLRs are at LLR_BASE + 24 v, bytes
   0 .. 5 for layer 0 (b(0) .. b(5)), 6 .. 11 for layer 1, 12 .. 17 for layer 2, 18 .. 23 for
   layer 3. A 128-bit beat holds 16 bytes, so vectors straddle beats.

Status word
-----------

Word 14 of the descriptor: [3:0] ``vtm_status_e``, [15:4] 0, [31:16] JOB_TAG bits 15:0 (see
:doc:`descriptor`). It is written with a single 4-byte write (WSTRB on those four bytes only).
