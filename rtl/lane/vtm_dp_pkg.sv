// vtm_dp_pkg: definitions shared by the discarded-path (DP) unit and the last-level/LLR unit.
// Function: the bit-occurrence flags of a path (one flag per bit and bit value, in LLR order)
//   and the inverse bit mapping of one real dimension (specification, chapter "Soft-output
//   K-Best detection", section "Constellation and bit mapping"), the DP list pair that passes
//   between the DP stages and the row slices a unit keeps of a vector's R and z.
// Latency: none (package).
// Handshakes: none; the interfaces that carry these types are described in the user modules.
// Each user of the package uses only some of the constants.
/* verilator lint_off UNUSEDPARAM */
package vtm_dp_pkg;

  import vtm_pkg::*;
  import vtm_lane_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Bit positions. Bit q = layer * MBITS_MAX + j is bit b(j) of the layer (LLR order for 256-QAM;
  // the output maps q to byte layer * m + j). Bit b(2t) is bit c(t) of the real part, b(2t+1)
  // bit c(t) of the imaginary part. Flag 2q + v: "a path with bit q equal to v".
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PBITS_MAX = MBITS_MAX / 2;  // bits per real dimension
  localparam int unsigned QBITS = NT_MAX * MBITS_MAX;  // bit positions
  localparam int unsigned OCC_W = 2 * QBITS;  // flags
  localparam int unsigned QBIT_W = $clog2(QBITS);

  localparam int unsigned LAYER_OCC = 2 * MBITS_MAX;  // flags of one layer

  typedef logic [OCC_W-1:0] vtm_occ_t;

  // Flags of the layers at and above ROW: the paths of a level on complex row ROW have no
  // decided symbol below layer ROW, so the flags below ROW * LAYER_OCC are 0 there.
  function automatic vtm_occ_t occ_live(vtm_occ_t occ, int unsigned row);
    vtm_occ_t o;
    o = '0;
    for (int unsigned b = row * LAYER_OCC; b < OCC_W; b++) begin
      o[b] = occ[b];
    end
    return o;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // DP list between the stages: one or two entries per transfer, in DP id order; a vector without
  // entries is one transfer with valid = 0 and last = 1.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [VID_W-1:0] vid;
    logic [1:0]       valid;  // 2'b01: path[0] alone, 2'b11: path[0] then path[1], 2'b00: none
    logic             last;   // last transfer of the vector
    vtm_path_t [1:0]  path;
  } vtm_dp_pair_t;

  // What a unit keeps of a vector's context: complex row ROW of R and element ROW of z (the
  // last-level/LLR unit's row 0).
  typedef struct packed {
    logic [VID_W-1:0]          vid;
    logic [LVL_W-1:0]          level;  // level of the vector at the stage
    logic [NT_W-1:0]           nt;
    vtm_mod_e                  modu;
    vtm_rz_cplx_t [NT_MAX-1:0] r;      // r[ROW][0 .. NT_MAX-1]
    vtm_rz_cplx_t              z;      // z[ROW]
  } vtm_dp_slice_t;

  // What the completion at the last level keeps of a vector's context: the real part of complex
  // row 0, i.e. the clamped diagonal d_0, Re z[0] and the coefficients r[0][1 .. NT_MAX-1]
  // (columns at and above NT zero), with the constellation.
  typedef struct packed {
    vtm_mod_e                  modu;
    logic [RZ_W-2:0]           d;
    logic signed [RZ_W-1:0]    zp;
    vtm_rz_cplx_t [NT_MAX-1:1] r;
  } vtm_dp_fslice_t;

  // Bit-occurrence table of one vector at one level, from the note-bit-occurrences block to the
  // tag block, with the size of the level's DP list.
  typedef struct packed {
    logic [VID_W-1:0]  vid;
    logic [1:0]        mlog;    // log2(M) - 1
    logic [RANK_W-1:0] dp_cnt;  // |DP_l|
    vtm_occ_t          occ;
  } vtm_dp_tok_t;

  // ---------------------------------------------------------------------------------------------
  // Inverse bit mapping of one real dimension (specification, section "Constellation and bit
  // mapping"): c(0) = 1 for x < 0; a(1) = |x|; for t = 1 .. p-1 with h = 2^(p-t):
  // c(t) = a(t) > h and a(t+1) = |a(t) - h|. mlog = p - 1. Bits t >= p are 0. The constellation
  // selects one of four fixed mappings (constant thresholds, no shifter).
  // ---------------------------------------------------------------------------------------------
  function automatic logic [PBITS_MAX-1:0] sym_bits_p(vtm_sym_t x, int unsigned p);
    logic [SYM_W-1:0] a;
    logic [SYM_W-1:0] h;
    logic [PBITS_MAX-1:0] c;
    c    = '0;
    c[0] = (x < 0);
    a    = unsigned'((x < 0) ? -x : x);
    for (int unsigned t = 1; t < PBITS_MAX; t++) begin
      if (t < p) begin
        h    = SYM_W'(32'd1 << (p - t));
        c[t] = (a > h);
        a    = (a > h) ? (a - h) : (h - a);
      end
    end
    return c;
  endfunction

  function automatic logic [PBITS_MAX-1:0] sym_bits(vtm_sym_t x, logic [1:0] mlog);
    logic [PBITS_MAX-1:0] c;
    case (mlog)
      2'd0:    c = sym_bits_p(x, 1);
      2'd1:    c = sym_bits_p(x, 2);
      2'd2:    c = sym_bits_p(x, 3);
      default: c = sym_bits_p(x, 4);
    endcase
    return c;
  endfunction

  // Flags of every decided symbol of a path (a symbol 0 is not decided and sets none): flag
  // 2q + c(t) of each bit q of the constellation.
  function automatic vtm_occ_t path_occ(vtm_path_sym_t path, logic [1:0] mlog);
    vtm_occ_t occ;
    vtm_sym_t s;
    logic [PBITS_MAX-1:0] c;
    logic dec;
    occ = '0;
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        s = (part == 1) ? path[i].im : path[i].re;
        c = sym_bits(s, mlog);
        for (int unsigned t = 0; t < PBITS_MAX; t++) begin
          dec                             = (s != '0) && (t <= 32'(mlog));
          occ[2*(i*MBITS_MAX+2*t+part)]   = dec & ~c[t];
          occ[2*(i*MBITS_MAX+2*t+part)+1] = dec & c[t];
        end
      end
    end
    return occ;
  endfunction

endpackage
