// vtm_dp_stage: the DP unit beside level stage ST+1 (one DP level l = 2 .. 2NT-1 of a vector).
// Function: (1) ZF completion of the chosen DPs of the earlier levels by this level, two per
//   cycle (vtm_dp_zf; a vector at level 2 has an empty list, and stage index 1, which sees
//   level 2 only, has no completion); (2) the bit-occurrence table from
//   the level's K-Best paths and the completed list (vtm_dp_nbo); (3) tagging of DP_l in key
//   order (vtm_dp_tag); (4) the vector's new list, the completed entries then the chosen ones
//   (DP id order), packed into pairs for the next DP stage (vtm_dp_pack). The row of the level
//   is derived from the stage's slice of the vector context (vtm_kb_row).
// Latency: the list leaves about 7 cycles after the later of the list's last pair and the last
//   discarded path (ZF 5, merge, pack); the token for the tagging comes from the ZF's tap
//   (stage 3), so the chosen paths are ready about when the completed list leaves the ZF.
// Throughput: per vector max(ceil(A/2), n_l, |DP_l|, ceil(A'/2)) cycles with A entries in and
//   A' out; the level stage never waits for the list (its paths are queued here).
// Handshakes: valid/ready everywhere. ctx is taken when the slice and both info FIFOs (and, with
//   FWD_SLICE, the slice output) have room; the output list comes from a register.
module vtm_dp_stage
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
#(
    parameter int unsigned ST        = 1,
    parameter int unsigned K_MAX     = 16,
    parameter vtm_mod_e    MOD_MAX   = MOD_QAM256,
    parameter int unsigned LIST_MAX  = 25,
    parameter bit          FWD_SLICE = 1'b0         // copy each slice to slice_o (last DP stage)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // From the level stage: context, K-Best paths and discarded paths of the level
    input  logic             ctx_valid_i,
    output logic             ctx_ready_o,
    input  vtm_lane_dp_ctx_t ctx_i,
    input  logic             kb_valid_i,
    output logic             kb_ready_o,
    input  vtm_lane_kb_t     kb_i,
    input  logic             dp_valid_i,
    output logic             dp_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_lane_dp_t     dp_i,           // vid, level and idx are for the bound checker
    // verilator lint_on UNUSEDSIGNAL
    // Chosen-DP list from the DP stage above (vectors above level 2 here)
    input  logic             prev_valid_i,
    output logic             prev_ready_o,
    input  vtm_dp_pair_t     prev_i,
    // Chosen-DP list to the next DP stage
    output logic             next_valid_o,
    input  logic             next_ready_i,
    output vtm_dp_pair_t     next_o,
    // Row 0, real part, of each vector (FWD_SLICE), for the completion at the last level
    output logic             slice_valid_o,
    input  logic             slice_ready_i,
    output vtm_dp_fslice_t   slice_o
);

  localparam int unsigned ROW = NT_MAX - 1 - ST / 2;
  localparam bit IS_IM = ((ST % 2) == 0);
  // Queue depths: the highest fill level of each queue over every lane test, both parameter
  // sets (make run-tb_lane_<test>, run-tb_lane_tc_<test>, run-tb_lane on two seeds, measured
  // with a probe on every FIFO), plus one, so that no queue was ever full in those runs and
  // every cycle of them is as with the earlier depths (8 slices and sizes, 6 K-Best tokens,
  // ceil(LIST_MAX/2) completed pairs, K_LIMIT-1 discarded paths). The DP chain lags the level
  // pipeline by at most three vectors there (lst_info, kbq).
  localparam int unsigned SLC_DEPTH = 3;  // slices for the completion (highest fill 2)
  localparam int unsigned KBI_DEPTH = 2;  // sizes of the K-Best side (1)
  localparam int unsigned LSI_DEPTH = 4;  // sizes of the list side (3)
  localparam int unsigned KBQ_DEPTH = 4;  // K-Best tokens waiting for their list (3)
  // Completed pairs: a vector's whole list, ceil(LIST_MAX/2) pairs, and discarded paths,
  // K_LIMIT - 1: these two hold lists whose length depends on the data, so they keep the
  // structural depths (the tests' highest fills, 7 and 11, are no bound).
  localparam int unsigned CMP_DEPTH = (LIST_MAX + 1) / 2;
  localparam int unsigned DP_DEPTH = K_LIMIT - 1;
  localparam logic [LVL_W-1:0] LVL_TWO = 2;  // the first DP level

  if ((ST < 1) || (ST >= KB_STAGES)) begin : gen_st_check
    $error("vtm_dp_stage: ST must be 1 .. KB_STAGES-1 (stage 1 is never a DP level)");
  end
  if ((K_MAX < 2) || (K_MAX > K_LIMIT)) begin : gen_k_check
    $error("vtm_dp_stage: K_MAX must be 2 .. K_LIMIT");
  end

  typedef struct packed {
    logic [VID_W-1:0] vid;
    vtm_mod_e         modu;
  } info_t;

  // The part of a vector's context that the stage's ZF completion reads: complex row ROW of R
  // right of the diagonal (columns ROW+1 .. NT_MAX-1, those at and above NT zero), the clamped
  // diagonal, the stage's part of z[ROW] and the sizes. Stage index 1 is level 2 for every vector
  // it sees, whose list is empty: it has no slice and no completion.
  localparam bit HAS_LIST = (ST > 1);
  localparam int unsigned NCOL = NT_MAX - 1 - ROW;

  typedef struct packed {
    logic [VID_W-1:0]       vid;
    logic                   lvl_two;  // the vector is at level 2 here (its list is empty)
    vtm_mod_e               modu;
    logic [RZ_W-2:0]        d;
    logic signed [RZ_W-1:0] zp;
  } slc_hdr_t;

  // Paths as the stage's queues hold them: layers ROW .. NT_MAX-1 (no path of this level or of
  // the list completed to it decides a layer below ROW; the bound checker asserts it): spath_t,
  // spair_t, path_cut, path_ext.
  `include "vtm_dp_spath.svh"

  localparam int unsigned HDR_W = $bits(slc_hdr_t);
  localparam int unsigned COL_W = $bits(vtm_rz_cplx_t);
  localparam int unsigned SLC_W = HDR_W + NCOL * COL_W;

  // ---------------------------------------------------------------------------------------------
  // Contexts: the slice for the ZF completion, the sizes for both sides of the table.
  // ---------------------------------------------------------------------------------------------
  logic     [              SLC_W-1:0] slc_in;
  logic                               slc_in_ready;
  logic                               kbi_in_ready;
  logic                               kbi_valid;
  logic                               kbi_ready;
  logic     [                    1:0] kbi_modu;
  logic                               lsi_in_ready;
  logic                               lsi_valid;
  logic                               lsi_ready;
  info_t                              lsi;
  logic                               ctx_fire;
  logic     [$clog2(KBI_DEPTH+1)-1:0] kbi_count;
  logic     [$clog2(LSI_DEPTH+1)-1:0] lsi_count;
  logic     [ $clog2(DP_DEPTH+1)-1:0] dp_count;
  logic     [$clog2(SLC_DEPTH+1)-1:0] slc_count;
  logic     [$clog2(CMP_DEPTH+1)-1:0] cmp_count;
  slc_hdr_t                           slc_in_hdr;
  // Values no logic reads (the FIFO fill levels, for the bound checker; at stage index 1 the
  // list input and the slice); slang exempts the name _ from its unused checks.
  // verilator lint_off UNUSEDSIGNAL
  logic                               _;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    slc_in_hdr.vid     = ctx_i.ctx.vid;
    slc_in_hdr.lvl_two = (ctx_i.level == LVL_TWO);
    slc_in_hdr.modu    = ctx_i.ctx.params.modu;
    slc_in_hdr.d       = ctx_i.ctx.r[ROW][ROW].re[RZ_W-1] ? '0 : ctx_i.ctx.r[ROW][ROW].re[RZ_W-2:0];
    slc_in_hdr.zp      = IS_IM ? ctx_i.ctx.z[ROW].im : ctx_i.ctx.z[ROW].re;
  end

  assign slc_in[HDR_W-1:0] = slc_in_hdr;
  for (genvar j = 0; j < NCOL; j++) begin : gen_col
    assign slc_in[HDR_W+j*COL_W+:COL_W] =
        (ROW + 1 + j < 32'(ctx_i.ctx.params.nt)) ? ctx_i.ctx.r[ROW][ROW+1+j] : '0;
  end

  // Row 0, real part, for the last level.
  always_comb begin
    slice_o      = '0;
    slice_o.modu = ctx_i.ctx.params.modu;
    slice_o.d    = ctx_i.ctx.r[0][0].re[RZ_W-1] ? '0 : ctx_i.ctx.r[0][0].re[RZ_W-2:0];
    slice_o.zp   = ctx_i.ctx.z[0].re;
    for (int unsigned j = 1; j < NT_MAX; j++) begin
      if (j < 32'(ctx_i.ctx.params.nt)) begin
        slice_o.r[j] = ctx_i.ctx.r[0][j];
      end
    end
  end

  assign ctx_ready_o   = slc_in_ready & kbi_in_ready & lsi_in_ready & (~FWD_SLICE | slice_ready_i);
  assign ctx_fire      = ctx_valid_i & ctx_ready_o;
  assign slice_valid_o = FWD_SLICE & ctx_valid_i & slc_in_ready & kbi_in_ready & lsi_in_ready;

  vtm_fifo #(
      .WIDTH($bits(vtm_mod_e)),
      .DEPTH(KBI_DEPTH)
  ) u_kbi_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_fire),
      .in_ready_o (kbi_in_ready),
      .in_data_i  (ctx_i.ctx.params.modu),
      .out_valid_o(kbi_valid),
      .out_ready_i(kbi_ready),
      .out_data_o (kbi_modu),
      .count_o    (kbi_count)
  );

  vtm_fifo #(
      .WIDTH($bits(info_t)),
      .DEPTH(LSI_DEPTH)
  ) u_lsi_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_fire),
      .in_ready_o (lsi_in_ready),
      .in_data_i  ({ctx_i.ctx.vid, ctx_i.ctx.params.modu}),
      .out_valid_o(lsi_valid),
      .out_ready_i(lsi_ready),
      .out_data_o (lsi),
      .count_o    (lsi_count)
  );

  // ---------------------------------------------------------------------------------------------
  // ZF completion: the list from the stage above, or an empty list at level 2. The completed
  // list goes to the table from the ZF tap (its bits are final two cycles before its PEDs, so
  // the token and the tagging start that much earlier) and to the output queue from the ZF
  // output.
  // ---------------------------------------------------------------------------------------------
  logic         zf_tap_valid;
  logic         zf_tap_ready;
  vtm_dp_pair_t zf_tap;
  logic         cmp_valid;
  logic         cmp_ready;
  vtm_dp_pair_t cmp;
  logic         chs_valid;
  logic         chs_ready;
  vtm_dp_pair_t chs;

  if (HAS_LIST) begin : gen_zf
    logic                     slc_valid;
    logic                     slc_pop;
    logic         [SLC_W-1:0] slc;
    slc_hdr_t                 slc_hdr;
    logic                     zf_in_valid;
    logic                     zf_in_ready;
    vtm_dp_pair_t             zf_in;
    vtm_rmat_t                slc_r;
    vtm_zvec_t                slc_z;
    vtm_kb_row_t              row;
    logic                     zf_out_valid;
    logic                     zf_out_ready;
    vtm_dp_pair_t             zf_out;
    vtm_fifo #(
        .WIDTH(SLC_W),
        .DEPTH(SLC_DEPTH)
    ) u_slc_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ctx_fire),
        .in_ready_o (slc_in_ready),
        .in_data_i  (slc_in),
        .out_valid_o(slc_valid),
        .out_ready_i(slc_pop),
        .out_data_o (slc),
        .count_o    (slc_count)
    );

    assign slc_hdr = slc[HDR_W-1:0];

    always_comb begin
      if (slc_hdr.lvl_two) begin
        zf_in       = '0;
        zf_in.vid   = slc_hdr.vid;
        zf_in.last  = 1'b1;
        zf_in_valid = slc_valid;
      end else begin
        zf_in       = prev_i;
        zf_in_valid = slc_valid & prev_valid_i;
      end
    end

    assign prev_ready_o = slc_valid & ~slc_hdr.lvl_two & zf_in_ready;
    assign slc_pop      = zf_in_valid & zf_in_ready & zf_in.last;

    // The slice as the row setup reads it: row ROW of R (columns already masked by NT) and z.
    always_comb begin
      slc_r              = '0;
      slc_z              = '0;
      slc_r[ROW][ROW].re = signed'({1'b0, slc_hdr.d});
      for (int unsigned j = ROW + 1; j < NT_MAX; j++) begin
        slc_r[ROW][j] = slc[HDR_W+(j-ROW-1)*COL_W+:COL_W];
      end
      if (IS_IM) begin
        slc_z[ROW].im = slc_hdr.zp;
      end else begin
        slc_z[ROW].re = slc_hdr.zp;
      end
    end

    vtm_kb_row #(
        .ROW     (ROW),
        .IS_IM   (IS_IM),
        .DMUL_ALL(1'b0)    // the completion makes its multiples of d itself
    ) u_row (
        .r_i   (slc_r),
        .z_i   (slc_z),
        .nt_i  (NT_W'(NT_MAX)),
        .modu_i(slc_hdr.modu),
        .row_o (row)
    );

    vtm_dp_zf #(
        .ROW    (ROW),
        .IS_IM  (IS_IM),
        .MOD_MAX(MOD_MAX)
    ) u_zf (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (zf_in_valid),
        .in_ready_o (zf_in_ready),
        .in_pair_i  (zf_in),
        .row_i      (row),
        .out_valid_o(zf_out_valid),
        .out_ready_i(zf_out_ready),
        .out_pair_o (zf_out),
        .tap_valid_o(zf_tap_valid),
        .tap_ready_i(zf_tap_ready),
        .tap_pair_o (zf_tap)
    );

    spair_t cmp_in;
    spair_t cmp_q;

    always_comb begin
      cmp_in.vid   = zf_out.vid;
      cmp_in.valid = zf_out.valid;
      cmp_in.last  = zf_out.last;
      for (int unsigned e = 0; e < 2; e++) begin
        cmp_in.path[e] = path_cut(zf_out.path[e]);
      end
      cmp.vid   = cmp_q.vid;
      cmp.valid = cmp_q.valid;
      cmp.last  = cmp_q.last;
      for (int unsigned e = 0; e < 2; e++) begin
        cmp.path[e] = path_ext(cmp_q.path[e]);
      end
    end

    vtm_fifo #(
        .WIDTH($bits(spair_t)),
        .DEPTH(CMP_DEPTH)
    ) u_cmp_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (zf_out_valid),
        .in_ready_o (zf_out_ready),
        .in_data_i  (cmp_in),
        .out_valid_o(cmp_valid),
        .out_ready_i(cmp_ready),
        .out_data_o (cmp_q),
        .count_o    (cmp_count)
    );
  end else begin : gen_no_zf
    // Level 2: the completed list is empty. The table's list side takes one empty transfer per
    // vector (from the size queue), and the merge sees an empty completed list that ends at
    // once, so the output is the chosen list. The chosen list's vid names the vector.
    assign slc_count    = '0;
    assign cmp_count    = '0;
    assign slc_in_ready = 1'b1;
    assign prev_ready_o = 1'b1;
    assign zf_tap_valid = lsi_valid;

    always_comb begin
      zf_tap      = '0;
      zf_tap.vid  = lsi.vid;
      zf_tap.last = 1'b1;
      cmp         = '0;
      cmp.vid     = chs.vid;
      cmp.last    = 1'b1;
    end

    assign cmp_valid = 1'b1;
  end

  assign _ = ^{kbi_count, lsi_count, dp_count, slc_count, cmp_count, prev_valid_i, prev_i,
               zf_tap_ready, cmp_ready, slc_in};

  // ---------------------------------------------------------------------------------------------
  // Bit-occurrence table.
  // ---------------------------------------------------------------------------------------------
  logic        tok_valid;
  logic        tok_ready;
  vtm_dp_tok_t tok;

  vtm_dp_nbo #(
      .KBQ_DEPTH(KBQ_DEPTH),
      .ROW      (ROW)
  ) u_nbo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .kb_info_valid_i (kbi_valid),
      .kb_info_ready_o (kbi_ready),
      .kb_info_modu_i  (vtm_mod_e'(kbi_modu)),
      .lst_info_valid_i(lsi_valid),
      .lst_info_ready_o(lsi_ready),
      .lst_info_vid_i  (lsi.vid),
      .lst_info_modu_i (lsi.modu),
      .kb_valid_i      (kb_valid_i),
      .kb_ready_o      (kb_ready_o),
      .kb_i            (kb_i),
      .lst_valid_i     (zf_tap_valid),
      .lst_ready_o     (zf_tap_ready),
      .lst_i           (zf_tap),
      .tok_valid_o     (tok_valid),
      .tok_ready_i     (tok_ready),
      .tok_o           (tok)
  );

  // ---------------------------------------------------------------------------------------------
  // Tagging of DP_l.
  // ---------------------------------------------------------------------------------------------
  // A queued discarded path: vid, level and idx are for the bound checker only.
  typedef struct packed {
    logic   last;
    spath_t path;
  } dpq_t;

  logic         dpq_valid;
  logic         dpq_ready;
  dpq_t         dpq;
  logic         tag_valid;
  logic         tag_ready;
  vtm_dp_pair_t tag;
  logic         tgp_valid;
  logic         tgp_ready;
  vtm_dp_pair_t tgp;

  vtm_fifo #(
      .WIDTH($bits(dpq_t)),
      .DEPTH(DP_DEPTH)
  ) u_dp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dp_valid_i),
      .in_ready_o (dp_ready_o),
      .in_data_i  ({dp_i.last, path_cut(dp_i.path)}),
      .out_valid_o(dpq_valid),
      .out_ready_i(dpq_ready),
      .out_data_o (dpq),
      .count_o    (dp_count)
  );

  vtm_dp_tag #(
      .ROW(ROW)
  ) u_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tok_valid_i(tok_valid),
      .tok_ready_o(tok_ready),
      .tok_i      (tok),
      .dp_valid_i (dpq_valid),
      .dp_ready_o (dpq_ready),
      .dp_last_i  (dpq.last),
      .dp_path_i  (path_ext(dpq.path)),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_ready),
      .out_o      (tag)
  );

  vtm_dp_pack #(
      .ROW  (ROW),
      .IS_IM(IS_IM)
  ) u_tag_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (tag_valid),
      .in_ready_o  (tag_ready),
      .in_i        (tag),
      .in_x_valid_i(1'b0),
      .in_x_i      ('0),
      .out_valid_o (tgp_valid),
      .out_ready_i (tgp_ready),
      .out_o       (tgp)
  );

  // The packer's output register holds the chosen pairs until the merge takes them.
  assign chs_valid = tgp_valid;
  assign chs       = tgp;
  assign tgp_ready = chs_ready;

  // ---------------------------------------------------------------------------------------------
  // Output list: the completed entries of the vector, then its chosen ones, repacked. The
  // completed list's last transfer is joined with the chosen list's first one when that keeps
  // at most three entries (the packer aligns them), so a vector costs ceil(A'/2) transfers and
  // not one more per half or empty end.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic {
    MRG_OLD = 1'b0,  // completed entries of the earlier levels
    MRG_NEW = 1'b1   // entries chosen at this level
  } mrg_e;

  mrg_e         mrg_q;
  logic         mrg_valid;
  logic         mrg_ready;
  vtm_dp_pair_t mrg;
  logic         mrg_x_valid;
  vtm_path_t    mrg_x;
  logic         cmp_end;  // the head is the completed list's last transfer
  logic         chs_none;  // the chosen list's head says: no entry chosen
  logic         join_two;  // the last completed transfer carries two entries
  logic         mrg_join;  // both heads go out in one transfer
  logic         cmp_fire;
  logic         chs_fire;

  assign cmp_end  = (mrg_q == MRG_OLD) & cmp_valid & cmp.last;
  assign chs_none = chs.last & (chs.valid == 2'b00);
  assign join_two = cmp.valid[1];
  assign mrg_join = cmp_end & chs_valid & (chs_none | ~join_two);

  always_comb begin
    mrg         = cmp;
    mrg.last    = 1'b0;
    mrg_valid   = 1'b0;
    mrg_x_valid = 1'b0;
    mrg_x       = chs.path[1];
    if (mrg_q == MRG_NEW) begin
      mrg       = chs;
      mrg_valid = chs_valid;
    end else if (!cmp.last) begin
      mrg_valid = cmp_valid;
    end else if (chs_valid && chs_none) begin
      // No entry chosen: the completed list ends the vector.
      mrg.last  = 1'b1;
      mrg_valid = cmp_valid;
    end else if (chs_valid && join_two) begin
      // Aligned: the completed list's last pair goes alone, the chosen pairs follow.
      mrg_valid = cmp_valid;
    end else if (chs_valid) begin
      // Zero or one completed entry, then the chosen list's first one or two.
      mrg.last  = chs.last;
      mrg_valid = cmp_valid;
      if (cmp.valid[0]) begin
        mrg.valid   = {1'b1, 1'b1};
        mrg.path[1] = chs.path[0];
        mrg_x_valid = chs.valid[1];
      end else begin
        mrg.valid   = chs.valid;
        mrg.path[0] = chs.path[0];
        mrg.path[1] = chs.path[1];
      end
    end
  end

  assign cmp_ready = (mrg_q == MRG_OLD) & mrg_ready & (~cmp.last | chs_valid);
  assign chs_ready = ((mrg_q == MRG_NEW) | mrg_join) & mrg_ready;
  assign cmp_fire  = cmp_valid & cmp_ready;
  assign chs_fire  = chs_valid & chs_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrg_q <= MRG_OLD;
    end else if (chs_fire && chs.last) begin
      mrg_q <= MRG_OLD;
    end else if (cmp_fire && cmp.last) begin
      mrg_q <= MRG_NEW;
    end
  end

  vtm_dp_pack #(
      .ROW  (ROW),
      .IS_IM(IS_IM)
  ) u_out_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (mrg_valid),
      .in_ready_o  (mrg_ready),
      .in_i        (mrg),
      .in_x_valid_i(mrg_x_valid),
      .in_x_i      (mrg_x),
      .out_valid_o (next_valid_o),
      .out_ready_i (next_ready_i),
      .out_o       (next_o)
  );

endmodule
