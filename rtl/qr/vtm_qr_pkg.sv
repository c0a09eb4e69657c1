// vtm_qr_pkg: definitions of the QR engine and its direction record.
// Function: number formats, micro-rotation counts and shift sequences, the canonical-signed-digit
//   constants, the annihilation pass table per (NR, NT), the direction record (vtm_dirrec_t, the
//   layout of the specification chapter "QR decomposition by CORDIC", section "Direction
//   record") and the internal operation and write-back structs that pass between the engine's
//   stages. All tables are hand-written constants typed in from that chapter.
// Latency: none (package).
package vtm_qr_pkg;

  import vtm_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Micro-rotations and direction record (specification, sections "CORDIC processors" and
  // "Direction record"; names and layout as fixed there).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CORDIC_2D_ITER = 16;  // micro-rotations of a 2D operation
  localparam int unsigned CORDIC_H3_ITER = 17;  // ... of a Householder 3D operation
  localparam int unsigned CORDIC_4D_ITER = 23;  // ... of a 4D operation
  localparam int unsigned QR_RE_DIRS = 3;  // direction bits per micro-rotation, 4D

  // One 2D vectoring of an Im pass (column j, row i).
  typedef struct packed {
    logic                      coarse;  // 1: input coarse rotation negated the operands
    logic [CORDIC_2D_ITER-1:0] dir;     // dir[n]: direction bit of micro-rotation n
  } vtm_qr_im_dir_t;

  // The vectoring of the Re pass of column j.
  typedef struct packed {
    // dir[n][b]: direction bit of operand b+2 (b = 0: x2, 1: x3, 2: x4) in micro-rotation n.
    // 4D: n < 23, b < 3. Householder 3D: n < 17, b < 2. 2D (operand y): n < 16, b = 0.
    logic [CORDIC_4D_ITER-1:0][QR_RE_DIRS-1:0] dir;
  } vtm_qr_re_dir_t;

  typedef struct packed {
    logic [NR_W-1:0]                         nr;  // 1 .. NR_MAX
    logic [NT_W-1:0]                         nt;  // 1 .. nr
    vtm_qr_im_dir_t [NT_MAX-1:0][NR_MAX-1:0] im;  // im[j][i]: IM j, row i (i >= j, i < nr)
    vtm_qr_re_dir_t [NT_MAX-1:0]             re;  // re[j]: RE j (j < nt, nr-1-j >= 1)
  } vtm_dirrec_t;

  // 4D shift sequence: every shift i with i mod 3 = 1 is used twice.
  localparam int unsigned QR_4D_SHIFT[CORDIC_4D_ITER] = '{
      0,
      1,
      1,
      2,
      3,
      4,
      4,
      5,
      6,
      7,
      7,
      8,
      9,
      10,
      10,
      11,
      12,
      13,
      13,
      14,
      15,
      16,
      16
  };
  // In 2D mode the 4D/2D processor runs the 2D operation (shifts 0 .. 15) on the 4D
  // micro-stages that hold the first use of each shift 0 .. 15; index of the 2D micro-rotation
  // each 4D micro-stage performs, or -1 where the stage passes its operands through.
  localparam int QR_4D_AS_2D[CORDIC_4D_ITER] = '{
      0,
      1,
      -1,
      2,
      3,
      4,
      -1,
      5,
      6,
      7,
      -1,
      8,
      9,
      10,
      -1,
      11,
      12,
      13,
      -1,
      14,
      15,
      -1,
      -1
  };

  // ---------------------------------------------------------------------------------------------
  // Number formats (specification, "Number formats and word lengths").
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned QR_W = 22;  // working word W, Q6.15, held in the register banks
  localparam int unsigned QR_C = 24;  // CORDIC word C, Q8.15, inside the processors
  localparam int unsigned QR_IN_SHIFT = 4;  // sample Q4.11 to W: exact left shift
  localparam int unsigned QR_ACC_W = 43;  // csd accumulator: C word times 2^19, exact
  localparam int unsigned QR_Z_SHIFT = 5;  // W (15 fraction bits) to Q5.10

  typedef logic signed [QR_W-1:0] vtm_qr_w_t;
  typedef logic signed [QR_C-1:0] vtm_qr_c_t;
  typedef logic signed [QR_ACC_W-1:0] vtm_qr_acc_t;

  typedef struct packed {
    vtm_qr_w_t im;
    vtm_qr_w_t re;
  } vtm_qr_cw_t;

  // ---------------------------------------------------------------------------------------------
  // Canonical-signed-digit constants. A digit {neg, pos} stands for -2^-pos (neg = 1) or
  // +2^-pos; the constant's value is the sum of its digits; CSD_P is its largest pos.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CSD_DIGITS = 8;

  typedef struct packed {
    logic       used;
    logic       neg;
    logic [4:0] pos;
  } vtm_qr_digit_t;

  typedef vtm_qr_digit_t [CSD_DIGITS-1:0] vtm_qr_csd_t;

  localparam vtm_qr_digit_t DNONE = '{used: 1'b0, neg: 1'b0, pos: 5'd0};

  // K2 = 39797 / 2^16: +1 +3 -6 -9 -12 +14 +16.
  localparam vtm_qr_csd_t QR_CSD_K2 = '{
      DNONE,
      '{1'b1, 1'b0, 5'd16},
      '{1'b1, 1'b0, 5'd14},
      '{1'b1, 1'b1, 5'd12},
      '{1'b1, 1'b1, 5'd9},
      '{1'b1, 1'b1, 5'd6},
      '{1'b1, 1'b0, 5'd3},
      '{1'b1, 1'b0, 5'd1}
  };
  localparam int unsigned QR_CSD_K2_P = 16;
  // K3 = 149081 / 2^18: +1 +4 +7 -9 +11 -13 -15 +18.
  localparam vtm_qr_csd_t QR_CSD_K3 = '{
      '{1'b1, 1'b0, 5'd18},
      '{1'b1, 1'b1, 5'd15},
      '{1'b1, 1'b1, 5'd13},
      '{1'b1, 1'b0, 5'd11},
      '{1'b1, 1'b1, 5'd9},
      '{1'b1, 1'b0, 5'd7},
      '{1'b1, 1'b0, 5'd4},
      '{1'b1, 1'b0, 5'd1}
  };
  localparam int unsigned QR_CSD_K3_P = 18;
  // K4 = 132523 / 2^19: +2 +8 -10 -13 -15 -17 -19.
  localparam vtm_qr_csd_t QR_CSD_K4 = '{
      DNONE,
      '{1'b1, 1'b1, 5'd19},
      '{1'b1, 1'b1, 5'd17},
      '{1'b1, 1'b1, 5'd15},
      '{1'b1, 1'b1, 5'd13},
      '{1'b1, 1'b1, 5'd10},
      '{1'b1, 1'b0, 5'd8},
      '{1'b1, 1'b0, 5'd2}
  };
  localparam int unsigned QR_CSD_K4_P = 19;

  // Constellation normalisation of R, indexed by vtm_mod_e.
  localparam vtm_qr_csd_t QR_CSD_NORM[4] = '{
      // QPSK 1/sqrt(2) = 46341 / 2^16: +0 -2 -4 +6 +8 +14 +16.
      '{
          DNONE,
          '{1'b1, 1'b0, 5'd16},
          '{1'b1, 1'b0, 5'd14},
          '{1'b1, 1'b0, 5'd8},
          '{1'b1, 1'b0, 5'd6},
          '{1'b1, 1'b1, 5'd4},
          '{1'b1, 1'b1, 5'd2},
          '{1'b1, 1'b0, 5'd0}
      },
      // 16-QAM 1/sqrt(10) = 82897 / 2^18: +2 +4 +8 -12 +14 +18.
      '{
          DNONE,
          DNONE,
          '{1'b1, 1'b0, 5'd18},
          '{1'b1, 1'b0, 5'd14},
          '{1'b1, 1'b1, 5'd12},
          '{1'b1, 1'b0, 5'd8},
          '{1'b1, 1'b0, 5'd4},
          '{1'b1, 1'b0, 5'd2}
      },
      // 64-QAM 1/sqrt(42) = 161799 / 2^20: +3 +5 -9 +17 -20.
      '{
          DNONE,
          DNONE,
          DNONE,
          '{1'b1, 1'b1, 5'd20},
          '{1'b1, 1'b0, 5'd17},
          '{1'b1, 1'b1, 5'd9},
          '{1'b1, 1'b0, 5'd5},
          '{1'b1, 1'b0, 5'd3}
      },
      // 256-QAM 1/sqrt(170) = 40211 / 2^19: +4 +6 -9 +11 +15 +17 -19.
      '{
          DNONE,
          '{1'b1, 1'b1, 5'd19},
          '{1'b1, 1'b0, 5'd17},
          '{1'b1, 1'b0, 5'd15},
          '{1'b1, 1'b0, 5'd11},
          '{1'b1, 1'b1, 5'd9},
          '{1'b1, 1'b0, 5'd6},
          '{1'b1, 1'b0, 5'd4}
      }
  };
  // Largest digit position of the normalisation constants: the output stage aligns all four to
  // it (an alignment by a power of two changes no rounded result).
  localparam int unsigned QR_CSD_NORM_P = 20;

  // ---------------------------------------------------------------------------------------------
  // Pass table (specification, "Passes per size"). Pass p is IM (p/2) for even p and RE (p/2)
  // for odd p; QR_PASS_STAGE gives the compute stage that runs it. The stage fixes the
  // processor: IM passes use a 2D processor (S1, S2 in 2D mode, S4), RE passes the 4D (S2),
  // Householder 3D (S3) or 2D (S4) processor.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned QR_PASS_MAX = 2 * NT_MAX - 1;
  localparam int unsigned QR_PASS_W = $clog2(QR_PASS_MAX + 1);
  // A word's tag counts the passes applied to it, 0 .. QR_PASS_MAX: as wide as a pass index.
  localparam int unsigned QR_TAG_W = QR_PASS_W;

  typedef enum logic [1:0] {
    QR_S1 = 2'd0,  // 2D processor, IM 0 as the elements stream in
    QR_S2 = 2'd1,  // 4D/2D configurable processor
    QR_S3 = 2'd2,  // Householder 3D processor
    QR_S4 = 2'd3   // 2D processor
  } vtm_qr_stage_e;

  localparam vtm_qr_stage_e QR_PASS_STAGE[NR_MAX][NT_MAX][QR_PASS_MAX] = '{
      '{  // NR = 1
          '{QR_S1, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4}
      },
      '{  // NR = 2: IM 0 (S1), RE 0 2D (S4), IM 1 (S4)
          '{QR_S1, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S1, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4}
      },
      '{  // NR = 3: IM 0 (S1), RE 0 3D (S3), then S4
          '{QR_S1, QR_S3, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S1, QR_S3, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S1, QR_S3, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4}
      },
      '{  // NR = 4: IM 0 (S1), RE 0 4D and IM 1 (S2), RE 1 3D (S3), then S4
          '{QR_S1, QR_S2, QR_S4, QR_S4, QR_S4, QR_S4, QR_S4},
          '{QR_S1, QR_S2, QR_S2, QR_S3, QR_S4, QR_S4, QR_S4},
          '{QR_S1, QR_S2, QR_S2, QR_S3, QR_S4, QR_S4, QR_S4},
          '{QR_S1, QR_S2, QR_S2, QR_S3, QR_S4, QR_S4, QR_S4}
      }
  };

  // Passes of a size: 2 NT - 1 for NR = NT, 2 NT for NR > NT.
  function automatic logic [QR_PASS_W:0] qr_num_passes(input logic [NR_W-1:0] nr,
                                                       input logic [NT_W-1:0] nt);
    return (nr == nt) ? {nt, 1'b0} - 1'b1 : {nt, 1'b0};
  endfunction

  // Whether stage s runs pass p for some size (elaboration only: which processors may write the
  // record field of pass p).
  function automatic logic qr_pass_in_stage(input int unsigned p, input vtm_qr_stage_e s);
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        if ((p < ((nr == nt) ? 2 * nt - 1 : 2 * nt)) && (QR_PASS_STAGE[nr-1][nt-1][p] == s)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Bits of the direction record that some size can set (elaboration only): nr, nt; im[j][i]
  // for i >= j; re[j].dir[n][b] within the processor of a stage that runs RE j for some size
  // (4D: n < 23, b < 3; Householder 3D: n < 17, b < 2; 2D: n < 16, b = 0). Every other bit is
  // 0 in every record, so the engine keeps no flop for it.
  function automatic vtm_dirrec_t qr_rec_mask();
    vtm_dirrec_t m;
    m    = '0;
    m.nr = '1;
    m.nt = '1;
    for (int unsigned j = 0; j < NT_MAX; j++) begin
      for (int unsigned i = j; i < NR_MAX; i++) begin
        m.im[j][i] = '1;
      end
      for (int unsigned n = 0; n < CORDIC_4D_ITER; n++) begin
        for (int unsigned b = 0; b < QR_RE_DIRS; b++) begin
          if ((qr_pass_in_stage(
                  2 * j + 1, QR_S2
              ) && (b < 3)) || (qr_pass_in_stage(
                  2 * j + 1, QR_S3
              ) && (n < CORDIC_H3_ITER) && (b < 2)) || (qr_pass_in_stage(
                  2 * j + 1, QR_S4
              ) && (n < CORDIC_2D_ITER) && (b == 0))) begin
            m.re[j].dir[n][b] = 1'b1;
          end
        end
      end
    end
    return m;
  endfunction

  // Operations stage s issues for a tile of NR x NT with nvec y vectors: IM j issues
  // (nr - j) (nt - j + nvec), RE j 1 + 2 (nt - j - 1 + nvec) (specification, "Passes per
  // size"). Elaboration only: it fills the admission table of the global controller.
  function automatic int unsigned qr_stage_ops(input vtm_qr_stage_e s, input int unsigned nr,
                                               input int unsigned nt, input int unsigned nvec);
    int unsigned ops;
    int unsigned j;
    ops = 0;
    for (int unsigned p = 0; p < ((nr == nt) ? 2 * nt - 1 : 2 * nt); p++) begin
      j = p >> 1;
      if (QR_PASS_STAGE[nr-1][nt-1][p] == s) begin
        if ((p & 1) == 0) begin
          ops += (nr - j) * (nt - j + nvec);
        end else begin
          ops += 1 + 2 * (nt - j - 1 + nvec);
        end
      end
    end
    return ops;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register bank geometry: column c < NT_MAX is H column c, column NT_MAX + v is y vector v.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned QR_COLS = NT_MAX + Y_PER_TILE;
  localparam int unsigned QR_COL_W = $clog2(QR_COLS);
  localparam int unsigned QR_ROW_W = $clog2(NR_MAX);
  // Tile slots: the engine's shared register bank holds QR_BANK_SLOTS tiles; a stage keeps up
  // to QR_SLOT_MAX of them; a slot index (bank or stage slot) has QR_SLOT_W bits.
  localparam int unsigned QR_BANK_SLOTS = 5;
  localparam int unsigned QR_SLOT_MAX = 8;
  localparam int unsigned QR_SLOT_W = $clog2(QR_SLOT_MAX);
  localparam int unsigned QR_WRITERS = 4;  // result writers of the bank: the processors of S1 .. S4
  // Direction sets of a stage: one per IM row, and the RE pass's, which shares index 0 with
  // IM row 0: IM 0 runs only in S1, which has no RE pass (the engine checks it at elaboration).
  localparam int unsigned QR_SETS = NR_MAX;
  localparam int unsigned QR_SET_W = $clog2(QR_SETS);
  localparam int unsigned QR_SET_RE = 0;

  typedef vtm_qr_cw_t [QR_COLS-1:0][NR_MAX-1:0] vtm_qr_mat_t;
  typedef logic [QR_COLS-1:0][NR_MAX-1:0][1:0][QR_TAG_W-1:0] vtm_qr_tags_t;

  // Everything a register bank slot holds about its tile besides the matrix.
  typedef struct packed {
    vtm_tile_hdr_t hdr;
    logic          err;
    vtm_dirrec_t   rec;
  } vtm_qr_meta_t;

  typedef enum logic {
    QR_OP_IM = 1'b0,  // 2D operation on (Re, Im) of one complex element of row `row`
    QR_OP_RE = 1'b1   // operation on one part of rows row .. of one column
  } vtm_qr_op_kind_e;

  // One operation as it travels down a processor pipeline.
  typedef struct packed {
    logic [QR_SLOT_W-1:0] slot;    // stage slot of the tile (selects the direction registers)
    logic [QR_PASS_W-1:0] pass;    // pass index; the result is tagged pass + 1
    vtm_qr_op_kind_e      kind;
    logic                 vec;     // vectoring (else rotation)
    logic [QR_COL_W-1:0]  col;
    logic [QR_ROW_W-1:0]  row;     // IM: the row; RE: the pivot row (first row of the vector)
    logic                 part;    // RE: 0 real parts, 1 imaginary parts
    logic [QR_SET_W-1:0]  set;     // direction set of the stage (IM: row, RE: QR_SET_RE)
    logic                 coarse;  // IM vectoring: the input coarse rotation negated
  } vtm_qr_op_t;

  // One write into a register bank slot: one column, any rows and parts.
  typedef struct packed {
    logic                    valid;
    logic [QR_SLOT_W-1:0]    slot;      // bank slot of the tile
    logic [QR_COL_W-1:0]     col;
    logic [NR_MAX-1:0][1:0]  we;        // [row][part]: part 0 re, 1 im
    vtm_qr_cw_t [NR_MAX-1:0] data;
    logic [QR_TAG_W-1:0]     tag;
    logic                    rec_we;    // a vectoring: write its record field
    logic [QR_PASS_W-1:0]    rec_pass;
    logic [QR_ROW_W-1:0]     rec_row;
    vtm_qr_re_dir_t          rec_dir;   // IM: {coarse, dir[15:0]} in the low 17 bits
  } vtm_qr_wr_t;

  // ---------------------------------------------------------------------------------------------
  // Arithmetic helpers.
  // ---------------------------------------------------------------------------------------------
  // A signed term +-rs(v, i) as an addend and a carry-in: rs(v, i) = (v >>> i) + v[i-1] (round
  // half up), and -rs(v, i) = ~(v >>> i) + ~v[i-1]; for i = 0 the term is exact. Shifts beyond
  // the word give the sign fill and the sign as rounding bit.
  typedef struct packed {
    vtm_qr_c_t val;
    logic      cin;
  } vtm_qr_term_t;

  function automatic vtm_qr_term_t qr_term(input vtm_qr_c_t v, input int unsigned i,
                                           input logic neg);
    vtm_qr_term_t t;
    logic         rbit;
    vtm_qr_c_t    sh;
    if (i == 0) begin
      rbit = 1'b0;
    end else if (i > QR_C) begin
      rbit = unsigned'(v[QR_C-1]);
    end else begin
      rbit = unsigned'(v[i-1]);
    end
    // Shifts of the whole word or more give the sign fill (written out: no shift by the width).
    if (i >= QR_C) begin
      sh = v >>> (QR_C - 1);
    end else begin
      sh = v >>> i;
    end
    t.val = neg ? ~sh : sh;
    t.cin = rbit ^ neg;
    return t;
  endfunction

  // Carry-save adder: a + b + c = sum + carry; cin fills the free bit 0 of the carry.
  typedef struct packed {
    vtm_qr_c_t sum;
    vtm_qr_c_t carry;
  } vtm_qr_cs_t;

  function automatic vtm_qr_cs_t qr_csa(input vtm_qr_c_t a, input vtm_qr_c_t b, input vtm_qr_c_t c,
                                        input logic cin);
    vtm_qr_cs_t r;
    r.sum   = a ^ b ^ c;
    r.carry = (((a & b) | (a & c) | (b & c)) << 1) | vtm_qr_c_t'(cin);
    return r;
  endfunction

  // Two-operand add with carry-in in one adder.
  function automatic vtm_qr_c_t qr_add(input vtm_qr_c_t a, input vtm_qr_c_t b, input logic cin);
    logic [QR_C:0] s;
    s = {a, 1'b1} + {b, cin};
    return signed'(QR_C'(s >> 1));
  endfunction

  // x + t1 + t2 + t3 (three signed terms): two carry-save levels and one carry-propagate add;
  // the terms' carry-ins fill the free bit 0 of each carry vector and the final adder.
  function automatic vtm_qr_c_t qr_sum4(input vtm_qr_c_t x, input vtm_qr_term_t t1,
                                        input vtm_qr_term_t t2, input vtm_qr_term_t t3);
    vtm_qr_cs_t l1;
    vtm_qr_cs_t l2;
    l1 = qr_csa(x, t1.val, t2.val, t1.cin);
    l2 = qr_csa(l1.sum, l1.carry, t3.val, t2.cin);
    return qr_add(l2.sum, l2.carry, t3.cin);
  endfunction

  // x + t1 + t2: one carry-save level and one carry-propagate add.
  function automatic vtm_qr_c_t qr_sum3(input vtm_qr_c_t x, input vtm_qr_term_t t1,
                                        input vtm_qr_term_t t2);
    vtm_qr_cs_t l1;
    l1 = qr_csa(x, t1.val, t2.val, t1.cin);
    return qr_add(l1.sum, l1.carry, t2.cin);
  endfunction

  // Saturation of a C word to W.
  function automatic vtm_qr_w_t qr_sat_w(input vtm_qr_c_t x);
    localparam int unsigned Guard = QR_C - QR_W + 1;
    if (x[QR_C-1-:Guard] == '0 || x[QR_C-1-:Guard] == '1) begin
      return x[QR_W-1:0];
    end
    return x[QR_C-1] ? signed'({1'b1, {(QR_W - 1) {1'b0}}}) : signed'({1'b0, {(QR_W - 1) {1'b1}}});
  endfunction

endpackage
