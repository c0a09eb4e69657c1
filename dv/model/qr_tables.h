// qr_tables.h: constant tables of the bit-true QR decomposition (specification chapter
// "QR decomposition by CORDIC"): number formats, micro-rotation shift sequences, canonical-
// signed-digit constants and the annihilation pass table per (NR, NT). Typed in by hand from the
// specification; the check dv/model/tests/check_qr.py compares the model with NumPy.
#ifndef VTM_QR_TABLES_H
#define VTM_QR_TABLES_H

namespace vtm_qr {

constexpr int kSampleFrac = 11;  // Q4.11 samples in
constexpr int kFrac = 15;        // W and C words: 15 fraction bits
constexpr int kWBits = 22;       // W word Q6.15
constexpr int kRzFrac = 10;      // Q5.10 out
constexpr int kRzBits = 16;

constexpr int kIter2d = 16;  // CORDIC_2D_ITER, shifts 0..15
constexpr int kIterH3 = 17;  // CORDIC_H3_ITER, i = 1..17
constexpr int kIter4d = 23;  // CORDIC_4D_ITER
constexpr int kShift4d[kIter4d] = {0, 1, 1, 2,  3,  4,  4,  5,  6,  7,  7, 8,
                                   9, 10, 10, 11, 12, 13, 13, 14, 15, 16, 16};

// A canonical-signed-digit constant: value = sum of sign[k] * 2^-pos[k].
struct Csd {
  int ndig;
  int sign[8];
  int pos[8];
};

constexpr Csd kK2 = {7, {+1, +1, -1, -1, -1, +1, +1}, {1, 3, 6, 9, 12, 14, 16}};
constexpr Csd kK3 = {8, {+1, +1, +1, -1, +1, -1, -1, +1}, {1, 4, 7, 9, 11, 13, 15, 18}};
constexpr Csd kK4 = {7, {+1, +1, -1, -1, -1, -1, -1}, {2, 8, 10, 13, 15, 17, 19}};
// Constellation normalisation, indexed by vtm_mod_e (QPSK, 16-, 64-, 256-QAM).
constexpr Csd kNorm[4] = {
    {7, {+1, -1, -1, +1, +1, +1, +1}, {0, 2, 4, 6, 8, 14, 16}},
    {6, {+1, +1, +1, -1, +1, +1}, {2, 4, 8, 12, 14, 18}},
    {5, {+1, +1, -1, +1, -1}, {3, 5, 9, 17, 20}},
    {7, {+1, +1, -1, +1, +1, +1, -1}, {4, 6, 9, 11, 15, 17, 19}},
};

enum PassKind { kIm = 0, kRe = 1 };
enum Proc { k2d = 0, kH3 = 1, k4d = 2 };

struct Pass {
  PassKind kind;
  int col;
  Proc proc;  // processor of the pass's vectoring(s)
};

constexpr int kMaxPasses = 7;

struct PassList {
  int npass;
  Pass pass[kMaxPasses];
};

// QR_PASS_TABLE[nr-1][nt-1]; entries with nt > nr are unused (npass 0).
constexpr PassList kPassTable[4][4] = {
    // nr = 1
    {{1, {{kIm, 0, k2d}}}, {0, {}}, {0, {}}, {0, {}}},
    // nr = 2
    {{2, {{kIm, 0, k2d}, {kRe, 0, k2d}}},
     {3, {{kIm, 0, k2d}, {kRe, 0, k2d}, {kIm, 1, k2d}}},
     {0, {}},
     {0, {}}},
    // nr = 3
    {{2, {{kIm, 0, k2d}, {kRe, 0, kH3}}},
     {4, {{kIm, 0, k2d}, {kRe, 0, kH3}, {kIm, 1, k2d}, {kRe, 1, k2d}}},
     {5, {{kIm, 0, k2d}, {kRe, 0, kH3}, {kIm, 1, k2d}, {kRe, 1, k2d}, {kIm, 2, k2d}}},
     {0, {}}},
    // nr = 4
    {{2, {{kIm, 0, k2d}, {kRe, 0, k4d}}},
     {4, {{kIm, 0, k2d}, {kRe, 0, k4d}, {kIm, 1, k2d}, {kRe, 1, kH3}}},
     {6,
      {{kIm, 0, k2d}, {kRe, 0, k4d}, {kIm, 1, k2d}, {kRe, 1, kH3}, {kIm, 2, k2d}, {kRe, 2, k2d}}},
     {7,
      {{kIm, 0, k2d},
       {kRe, 0, k4d},
       {kIm, 1, k2d},
       {kRe, 1, kH3},
       {kIm, 2, k2d},
       {kRe, 2, k2d},
       {kIm, 3, k2d}}}},
};

// Direction record bit positions (vtm_qr_pkg::vtm_dirrec_t, LSB = bit 0).
constexpr int kReDirBits = 3;
constexpr int kReRecBits = kIter4d * kReDirBits;  // 69
constexpr int kImRecBits = kIter2d + 1;           // 17
constexpr int kImBase = 4 * kReRecBits;           // 276
constexpr int kNtPos = kImBase + 16 * kImRecBits;  // 548
constexpr int kNrPos = kNtPos + 3;                 // 551
constexpr int kRecBits = kNrPos + 3;               // 554

}  // namespace vtm_qr

#endif  // VTM_QR_TABLES_H
