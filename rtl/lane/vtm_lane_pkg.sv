// vtm_lane_pkg: definitions inside one detection lane (vtm_lane).
// Function: number formats of the detection arithmetic (specification, chapter "Soft-output
//   K-Best detection", section "Word lengths"), the vector context that travels down the level
//   pipeline, the path items between level stages, the interfaces from the level stages to the
//   discarded-path (DP) unit and to the last-level/LLR unit, and the DP unit to LLR unit
//   interface; then the types private to the level stage (rtl/lane/vtm_kb_*.sv).
// Latency: none (package).
// Handshakes: every interface below is valid/ready, one item per transfer; the section
//   "Interfaces" inside the package gives each one's order and framing.
// Each user of the package uses only some of the constants.
/* verilator lint_off UNUSEDPARAM */
package vtm_lane_pkg;

  import vtm_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Interfaces (stable: the DP unit and the LLR unit are built against them).
  //
  // Level stages. The lane has KB_STAGES = 2 NT_MAX - 1 K-Best level stages, index st = 0 ..
  // KB_STAGES-1 for stage st+1 of the specification; stage 2 NT_MAX (the last level of every
  // job) is the last-level/LLR unit. Stage st+1 works on complex row i = NT_MAX-1-floor(st/2)
  // (its imaginary row for even st, its real row for odd st); a vector with NT layers is
  // processed at level l = st + 1 - 2 (NT_MAX - NT) when that is >= 1 and passes the stage
  // otherwise (in order, behind every earlier vector).
  //
  // Per stage, toward the next stage (from the last stage: toward vtm_llr_unit):
  //   ctx    vtm_lane_ctx_t     one per vector, every vector, before the vector's first path;
  //   kb     vtm_lane_kb_t      K_l, rank 0 first (ascending key {PED, parent rank}), last flag
  //                             on the final path; nothing for a vector the stage passes.
  // Per stage, toward vtm_dp_unit, only for vectors at a level 2 .. 2NT-1 (the DP levels):
  //   dp_ctx vtm_lane_dp_ctx_t  one per vector: the level and the context with vid, NT, the
  //                             constellation and the row of level l (the tag, the other
  //                             parameters and the other rows of r and z are 0);
  //   dp_kb  vtm_lane_kb_t      a copy of the kb stream; the last path's dp_cnt is |DP_l|;
  //   dp_dp  vtm_lane_dp_t      DP_l in key order, dp_cnt items, last flag on the final one;
  //                             nothing when dp_cnt = 0.
  // The three DP streams of one stage are independent handshakes; each keeps vector order.
  // vtm_dp_unit -> vtm_llr_unit: cdp vtm_lane_cdp_t, the chosen DPs completed to level 2NT, two
  //   per transfer in ascending (PED, DP id) order; at least one transfer per vector with NT >= 2
  //   (valid = 0, last = 1 for one without chosen DPs), none for NT = 1, vectors in lane order.
  // vtm_llr_unit -> vtm_lane: vtm_lane_out_t (vtm_pkg), vectors in lane order.
  // Files: rtl/lane/vtm_dp_unit.sv and rtl/lane/vtm_llr_unit.sv with their sub-modules
  // rtl/lane/vtm_dp_*.sv and rtl/lane/vtm_llr_*.sv (rtl/lane/lane.f lists them). The row setup
  // (vtm_kb_row) and the first-child block (vtm_kb_fc) of the level stage also serve the ZF
  // completions and the last-level expansion.
  // ---------------------------------------------------------------------------------------------

  // ---------------------------------------------------------------------------------------------
  // Pipeline shape.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned KB_STAGES = LEVELS_MAX - 1;  // K-Best level stages
  localparam int unsigned LVL_W = $clog2(LEVELS_MAX + 1);  // level 1 .. 2 NT_MAX
  localparam int unsigned VID_W = 6;  // lane-local vector number, wraps
  localparam int unsigned RANK_W = $clog2(K_LIMIT);  // rank in a K-Best list, 0 .. K-1
  localparam int unsigned KCNT_W = $clog2(K_LIMIT + 1);  // path counts 0 .. K
  localparam int unsigned DP_LIST_MAX = 25;  // chosen DPs of one vector (specification, W)
  localparam int unsigned DP_ID_W = $clog2(DP_LIST_MAX);

  // ---------------------------------------------------------------------------------------------
  // Number formats (doc/spec/detect.rst, "Word lengths").
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SYM_W = 5;  // real symbol: odd integer -15 .. 15; 0 = not decided
  localparam int unsigned PROD_W = 20;  // r * symbol, signed Q10.10
  localparam int unsigned L_W = 23;  // interference-cancelled value, signed Q13.10
  localparam int unsigned DMUL_W = 19;  // j * d for j <= 15, unsigned Q9.10
  localparam int unsigned E_W = 23;  // error e = L - d * symbol, signed Q13.10
  localparam int unsigned MAG_W = E_W + 1;  // |e| of a later child, unsigned, before saturation
  localparam int unsigned U_W = 15;  // min(|e|, 2^15 - 1), unsigned Q5.10
  localparam int unsigned SQ_W = 2 * U_W;  // u * u, unsigned Q10.20
  localparam int unsigned PED_W = 20;  // PED, unsigned Q10.10, saturating
  localparam int unsigned KEY_W = PED_W + RANK_W;  // sort key {PED, parent rank}
  localparam int unsigned U_MAX = (1 << U_W) - 1;
  localparam logic [PED_W-1:0] PED_MAX = '1;
  localparam int unsigned PED_ROUND = 1 << 9;  // rounding constant of (u * u + 2^9) >> 10
  localparam int unsigned PED_SHIFT = 10;

  typedef logic signed [SYM_W-1:0] vtm_sym_t;

  // Complex symbol of one layer: im is decided at the odd level of the layer, re at the even one.
  typedef struct packed {
    vtm_sym_t im;
    vtm_sym_t re;
  } vtm_csym_t;

  // Symbols of a path by layer (index = layer = column of H); 0 where not decided yet.
  typedef vtm_csym_t [NT_MAX-1:0] vtm_path_sym_t;

  typedef struct packed {
    logic [PED_W-1:0] ped;
    vtm_path_sym_t    sym;
  } vtm_path_t;

  // ---------------------------------------------------------------------------------------------
  // Vector context: travels down the level pipeline. A stage forwards R and z without the rows
  // that no later level reads (they are driven 0); entries below the diagonal and Im r[i][i]
  // are 0 everywhere in the lane.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [VID_W-1:0] vid;
    vtm_vec_tag_t     tag;
    vtm_det_params_t  params;
    vtm_rmat_t        r;
    vtm_zvec_t        z;
  } vtm_lane_ctx_t;

  // One K-Best path of a level: between level stages, to the DP unit and to the LLR unit.
  typedef struct packed {
    logic [VID_W-1:0]  vid;
    logic [LVL_W-1:0]  level;   // level of the path (1 .. 2NT-1)
    logic [RANK_W-1:0] rank;    // position in K_l, 0 first
    logic              last;    // last path of K_l
    logic [RANK_W-1:0] dp_cnt;  // on the last path: |DP_l| (0 .. K-1), else 0
    vtm_path_t         path;
  } vtm_lane_kb_t;

  // One discarded path of a level, to the DP unit.
  typedef struct packed {
    logic [VID_W-1:0]  vid;
    logic [LVL_W-1:0]  level;
    logic [RANK_W-1:0] idx;    // position in DP_l, 0 first
    logic              last;   // last entry of DP_l
    vtm_path_t         path;
  } vtm_lane_dp_t;

  // Vector context of a DP level, to the DP unit.
  typedef struct packed {
    logic [LVL_W-1:0] level;
    vtm_lane_ctx_t    ctx;
  } vtm_lane_dp_ctx_t;

  // Chosen DPs completed to level 2NT, DP unit to LLR unit.
  typedef struct packed {
    logic [VID_W-1:0]   vid;
    logic [1:0]         valid;  // path[0] alone, or path[0] then path[1]
    logic               last;
    vtm_path_t [1:0]    path;   // path[0] first in (PED, DP id) order
    logic [DP_ID_W-1:0] id0;    // DP id of path[0]
  } vtm_lane_cdp_t;

  // ---------------------------------------------------------------------------------------------
  // Level stage: row constants and list entries (private to rtl/lane/vtm_kb_*.sv).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MULT_N = 16;  // j * d for j = 0 .. 15
  localparam int unsigned LOOKAHEAD = 2;  // later children whose keys an entry carries

  // R and z as the lane stores them: per row i, row 0 first, the real diagonal Re r[i][i], the
  // entries r[i][j] for j > i ({im, re} each) and z[i] ({im, re}); the entries the lane ignores
  // (below the diagonal, Im r[i][i]) are not kept. Rows 0 .. n-1 are the low kb_rz_bits(n) bits,
  // so a stage that holds only the rows it and the later stages read keeps a prefix.
  localparam int unsigned RZ_PACK_W = RZ_W * NT_MAX * (NT_MAX + 2);  // all NT_MAX rows

  typedef logic [RZ_PACK_W-1:0] vtm_kb_rz_t;

  // Bits of rows 0 .. rows-1: row i takes RZ_W (1 + 2 (NT_MAX - i)).
  function automatic int unsigned kb_rz_bits(int unsigned rows);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < rows; i++) begin
      n += RZ_W * (1 + 2 * (NT_MAX - i));
    end
    return n;
  endfunction

  function automatic vtm_kb_rz_t kb_rz_pack(vtm_rmat_t r, vtm_zvec_t z);
    vtm_kb_rz_t  b;
    int unsigned off;
    b   = '0;
    off = 0;
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      b[off+:RZ_W] = unsigned'(r[i][i].re);
      off += RZ_W;
      for (int unsigned j = i + 1; j < NT_MAX; j++) begin
        b[off+:2*RZ_W] = r[i][j];
        off += 2 * RZ_W;
      end
      b[off+:2*RZ_W] = z[i];
      off += 2 * RZ_W;
    end
    return b;
  endfunction

  // The inverse of kb_rz_pack; the entries not kept are 0.
  function automatic vtm_rmat_t kb_rz_r(vtm_kb_rz_t b);
    vtm_rmat_t   r;
    int unsigned off;
    r   = '0;
    off = 0;
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      r[i][i].re = signed'(b[off+:RZ_W]);
      off += RZ_W;
      for (int unsigned j = i + 1; j < NT_MAX; j++) begin
        r[i][j] = b[off+:2*RZ_W];
        off += 2 * RZ_W;
      end
      off += 2 * RZ_W;
    end
    return r;
  endfunction

  function automatic vtm_zvec_t kb_rz_z(vtm_kb_rz_t b);
    vtm_zvec_t   z;
    int unsigned off;
    z   = '0;
    off = 0;
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      off += RZ_W * (1 + 2 * (NT_MAX - 1 - i));
      z[i] = b[off+:2*RZ_W];
      off += 2 * RZ_W;
    end
    return z;
  endfunction

  // The clamped diagonal d = max(Re r[i][i], 0) of a row, unsigned, and its multiples j * d for
  // j = 0 .. 15 by shift-add (at most two adds in series; 15 * 32767 < 2^19 never overflows
  // DMUL_W).
  localparam int unsigned KB_D_W = RZ_W - 1;

  function automatic logic [MULT_N-1:0][DMUL_W-1:0] kb_dmul(logic [KB_D_W-1:0] d_i);
    logic [MULT_N-1:0][DMUL_W-1:0] m;
    logic [DMUL_W-1:0]             d;
    logic [DMUL_W-1:0]             d3;
    logic [DMUL_W-1:0]             d12;
    d     = DMUL_W'(d_i);
    d3    = (d << 1) + d;
    d12   = (d << 3) + (d << 2);
    m[0]  = '0;
    m[1]  = d;
    m[2]  = d << 1;
    m[3]  = d3;
    m[4]  = d << 2;
    m[5]  = (d << 2) + d;
    m[6]  = (d << 2) + (d << 1);
    m[7]  = (d << 3) - d;
    m[8]  = d << 3;
    m[9]  = (d << 3) + d;
    m[10] = (d << 3) + (d << 1);
    m[11] = (d << 3) + d3;
    m[12] = d12;
    m[13] = d12 + d;
    m[14] = (d << 4) - (d << 1);
    m[15] = (d << 4) - d;
    return m;
  endfunction

  // Row of one level, derived once per vector from R and z. The row's interference term is
  // sum over layers j of (cx[j] * sx_j + cy[j] * sy_j): for the imaginary row sx = b, sy = a;
  // for the real row sx = a, sy = -b (the stage chooses the operands). Columns j <= i and
  // j >= NT have cx = cy = 0.
  typedef logic signed [RZ_W-1:0] vtm_coef_t;

  typedef struct packed {
    vtm_coef_t [NT_MAX-1:0]        cx;    // Re r[i][j]
    vtm_coef_t [NT_MAX-1:0]        cy;    // Im r[i][j]
    vtm_coef_t                     zp;    // Im z_i or Re z_i
    logic [MULT_N-1:0][DMUL_W-1:0] dmul;  // j * d_i
    logic [1:0]                    mlog;  // log2(M) - 1: 0 QPSK .. 3 256-QAM
  } vtm_kb_row_t;

  // State of a child whose key is carried ahead of its announcement.
  typedef enum logic [1:0] {
    LA_NONE  = 2'd0,  // the child does not exist (the parent is exhausted before it)
    LA_PEND  = 2'd1,  // symbol known, PED being computed by the sibling unit
    LA_KNOWN = 2'd2   // symbol and PED known
  } vtm_la_state_e;

  typedef struct packed {
    vtm_la_state_e    st;
    logic [PED_W-1:0] ped;
    vtm_sym_t         sym;
  } vtm_kb_la_t;

  localparam int unsigned LEFT_W = 4;  // steps left on one side of the first child, 0 .. 15
  // |e| of a frontier child as the frontier keeps it: min(|e|, 2^15). Only u = min(|e|, 2^15 - 1)
  // is read, and |e| only grows (by 2 d per step), so the kept value gives every later u exactly.
  localparam int unsigned MAGS_W = U_W + 1;
  localparam logic [MAGS_W-1:0] MAGS_MAX = MAGS_W'(U_MAX + 1);

  // Schnorr-Euchner frontier: the children not yet computed lie on the two sides of the first
  // child, "toward" (the direction of e1) and "away". Per side: the next symbol, the |e| of that
  // symbol (as kept: min(|e|, 2^15)) and the steps left before the side leaves Omega, that
  // symbol included. The child after the lookahead ones (nx) is the next symbol of its side,
  // ~side_aw (side_aw is the side preferred for the child after nx).
  typedef struct packed {
    logic              tw_up;    // the toward side lies above the first child (e1 >= 0)
    logic              side_aw;  // the next child is taken from the away side if it has one
    vtm_sym_t          sym_tw;
    vtm_sym_t          sym_aw;
    logic [MAGS_W-1:0] mag_tw;
    logic [MAGS_W-1:0] mag_aw;
    logic [LEFT_W-1:0] left_tw;
    logic [LEFT_W-1:0] left_aw;
  } vtm_kb_se_t;

  // A first child with everything the loop needs of its parent, as the FC block produces it and
  // as the sorter hands it over: a parent's current child, the next LOOKAHEAD children with
  // their keys, whether a child after those (nx, PED not computed) exists, and the frontier
  // (which holds nx).
  typedef struct packed {
    logic [RANK_W-1:0]          rank;      // parent rank
    logic [PED_W-1:0]           ped;       // current child's PED (key {ped, rank})
    vtm_sym_t                   sym;       // current child's symbol
    vtm_kb_la_t [LOOKAHEAD-1:0] la;        // next children, la[0] first
    logic                       nx_valid;
    vtm_kb_se_t                 se;        // frontier, nx included
    logic [PED_W-1:0]           ped_par;   // parent PED
    vtm_path_sym_t              path;      // parent's symbols
  } vtm_kb_ent_t;

  // The sorter and the NC loop sort keys, never payloads: a list entry is the sort key and the
  // slot of a payload table that holds the rest of the entry once (rtl/lane/vtm_kb_sorter.sv,
  // rtl/lane/vtm_kb_nc.sv).
  localparam int unsigned SRT_SLOT_W = $clog2(K_LIMIT + 2);  // sorter slot, 0 .. K_MAX+1
  // NC loop slot: the sorter's slot (hand-over by slot) or the hand-over position
  localparam int unsigned NC_SLOT_W = SRT_SLOT_W;

  typedef struct packed {
    logic [PED_W-1:0]  ped;
    logic [RANK_W-1:0] rank;
  } vtm_kb_key_t;

  typedef struct packed {
    vtm_kb_key_t           key;
    logic [SRT_SLOT_W-1:0] slot;
  } vtm_kb_srt_ent_t;

  typedef struct packed {
    vtm_kb_key_t          key;
    logic [NC_SLOT_W-1:0] slot;
  } vtm_kb_nc_ent_t;

  // Search state of a parent: changes with every announcement of one of its children.
  typedef struct packed {
    vtm_sym_t                   sym;
    vtm_kb_la_t [LOOKAHEAD-1:0] la;
    logic                       nx_valid;
    vtm_kb_se_t                 se;
  } vtm_kb_srch_t;

  // Payload of an entry: the search state and the parent's fixed part (PED and symbols).
  typedef struct packed {
    vtm_kb_srch_t     srch;
    logic [PED_W-1:0] ped_par;
    vtm_path_sym_t    path;
  } vtm_kb_pl_t;

  // A payload without the parent's undecided symbols: the low lo 5-bit symbols of the path
  // (layer 0 re, layer 0 im, layer 1 re, ...) are 0 in every parent of the level and not kept.
  localparam int unsigned PATH_SYM_W = 2 * NT_MAX * SYM_W;

  function automatic vtm_kb_pl_t kb_pl_mask(vtm_kb_pl_t p, int unsigned lo);
    vtm_kb_pl_t                  o;
    logic       [PATH_SYM_W-1:0] f;
    f = PATH_SYM_W'(p.path);
    for (int unsigned b = 0; b < PATH_SYM_W; b++) begin
      if (b < lo * SYM_W) begin
        f[b] = 1'b0;
      end
    end
    o      = p;
    o.path = vtm_path_sym_t'(f);
    return o;
  endfunction

  // Key and payload of an entry: each reads only its part of the entry.
  // verilator lint_off UNUSEDSIGNAL
  function automatic vtm_kb_key_t kb_ent_key(vtm_kb_ent_t e);
    return '{ped: e.ped, rank: e.rank};
  endfunction

  function automatic vtm_kb_pl_t kb_ent_pl(vtm_kb_ent_t e);
    vtm_kb_pl_t p;
    p.srch.sym      = e.sym;
    p.srch.la       = e.la;
    p.srch.nx_valid = e.nx_valid;
    p.srch.se       = e.se;
    p.ped_par       = e.ped_par;
    p.path          = e.path;
    return p;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic vtm_kb_ent_t kb_ent_join(vtm_kb_key_t k, vtm_kb_pl_t p);
    vtm_kb_ent_t e;
    e.rank     = k.rank;
    e.ped      = k.ped;
    e.sym      = p.srch.sym;
    e.la       = p.srch.la;
    e.nx_valid = p.srch.nx_valid;
    e.se       = p.srch.se;
    e.ped_par  = p.ped_par;
    e.path     = p.path;
    return e;
  endfunction

  // A parent entering the first-child block.
  typedef struct packed {
    logic              first;  // first parent of its vector: the row is sampled with it
    logic              last;   // last parent of its vector
    logic [RANK_W-1:0] rank;
    logic [PED_W-1:0]  ped;
    vtm_path_sym_t     path;
  } vtm_kb_par_t;

  // Side of the next SE child: 1 = away, 0 = toward; valid = 0 when both sides are used up.
  function automatic logic [1:0] kb_se_pick(logic side_aw, logic [LEFT_W-1:0] left_tw,
                                            logic [LEFT_W-1:0] left_aw);
    logic has_tw;
    logic has_aw;
    logic take_aw;
    has_tw  = (left_tw != '0);
    has_aw  = (left_aw != '0);
    take_aw = has_aw && (side_aw || !has_tw);
    return {has_tw || has_aw, take_aw};
  endfunction

  // Order of two sorter entries by validity and key {PED, parent rank}: valid before invalid,
  // then the smaller key first.
  function automatic logic kb_key_lt(logic a_valid, logic [KEY_W-1:0] a_key, logic b_valid,
                                     logic [KEY_W-1:0] b_key);
    return a_valid && (!b_valid || (a_key < b_key));
  endfunction

  // u = min(|e|, 2^15 - 1) of a non-negative |e|.
  function automatic logic [U_W-1:0] kb_sat_u(logic [MAG_W-1:0] mag);
    return (mag > MAG_W'(U_MAX)) ? U_W'(U_MAX) : mag[U_W-1:0];
  endfunction

  // The kept |e| of a frontier child: min(|e|, 2^15); one SE step further on its side: + 2 d.
  function automatic logic [MAGS_W-1:0] kb_mags(logic [MAG_W-1:0] mag);
    return (mag > MAG_W'(MAGS_MAX)) ? MAGS_MAX : mag[MAGS_W-1:0];
  endfunction

  // u of a kept |e|: min(m, 2^15 - 1); m <= 2^15, so m = 2^15 has its low bits 0.
  function automatic logic [U_W-1:0] kb_mags_u(logic [MAGS_W-1:0] m);
    return m[U_W-1:0] | {U_W{m[U_W]}};
  endfunction

  function automatic logic [MAGS_W-1:0] kb_mags_step(logic [MAGS_W-1:0] m, logic [DMUL_W-1:0] d2);
    logic [DMUL_W:0] sum;
    sum = (DMUL_W + 1)'(m) + (DMUL_W + 1)'(d2);
    return (sum > (DMUL_W + 1)'(MAGS_MAX)) ? MAGS_MAX : sum[MAGS_W-1:0];
  endfunction

  // Child PED: sat(parent PED + (u * u + 2^9) >> 10, PED_MAX), from the square u * u.
  function automatic logic [PED_W-1:0] kb_ped_add(logic [PED_W-1:0] ped, logic [SQ_W-1:0] sq);
    logic [PED_W:0] inc;
    logic [PED_W:0] sum;
    inc = (PED_W + 1)'(((SQ_W + 1)'(sq) + (SQ_W + 1)'(PED_ROUND)) >> PED_SHIFT);
    sum = (PED_W + 1)'(ped) + inc;
    return sum[PED_W] ? PED_MAX : sum[PED_W-1:0];
  endfunction

endpackage
