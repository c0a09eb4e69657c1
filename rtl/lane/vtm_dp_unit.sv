// vtm_dp_unit: discarded-path (DP) unit of the detection lane (the thesis, sections 3.3.2 and
//   4.4.2 to 4.4.5; specification, section "Discarded-path unit").
// Function: beside each level stage ST = 1 .. KB_STAGES-1 a vtm_dp_stage keeps the vector's
//   chosen-DP list: it completes the list by the stage's level (two ZF completions per cycle),
//   builds the bit-occurrence table from the level's K-Best paths and the completed list, tags
//   the level's discarded paths that fill a void and appends them. After the last DP stage the
//   list is completed by the last level (row 0, real part) and sorted by (PED, DP id) in
//   vtm_dp_sort, which delivers it two per cycle to the last-level/LLR unit. Stage index 0 is
//   always level 1 (never a DP level): its inputs are not used. A vector with NT = 1 has no DP
//   level and produces no output here.
// Latency: per DP level about 7 cycles after the later of its list and its DP_l; then 6 cycles
//   (last-level completion) and the sorter.
// Throughput: one vector per max(K, 4) cycles except lists longer than twice that, which hold
//   a stage for ceil(A/2) cycles.
// Handshakes: valid/ready on every port, vectors in lane order on each; the three streams of a
//   stage are independent.
module vtm_dp_unit
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
#(
    parameter int unsigned K_MAX   = 16,
    parameter vtm_mod_e    MOD_MAX = MOD_QAM256
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // From the level stages (index = stage ST; index 0 is not used): context of a DP level
    input  logic             [KB_STAGES-1:0] lvl_dp_ctx_valid_i,
    output logic             [KB_STAGES-1:0] lvl_dp_ctx_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_lane_dp_ctx_t [KB_STAGES-1:0] lvl_dp_ctx_i,
    // K-Best paths of the level (the last one carries |DP_l|)
    input  logic             [KB_STAGES-1:0] lvl_dp_kb_valid_i,
    output logic             [KB_STAGES-1:0] lvl_dp_kb_ready_o,
    input  vtm_lane_kb_t     [KB_STAGES-1:0] lvl_dp_kb_i,
    // Discarded paths DP_l in key order
    input  logic             [KB_STAGES-1:0] lvl_dp_dp_valid_i,
    output logic             [KB_STAGES-1:0] lvl_dp_dp_ready_o,
    input  vtm_lane_dp_t     [KB_STAGES-1:0] lvl_dp_dp_i,
    // verilator lint_on UNUSEDSIGNAL
    // Chosen DPs completed to the last level, two per transfer in (PED, DP id) order
    output logic                             dp_llr_cdp_valid_o,
    input  logic                             dp_llr_cdp_ready_i,
    output vtm_lane_cdp_t                    dp_llr_cdp_o
);

  // Chosen DPs of one vector, largest over the sizes of the configuration (specification, bound W
  // of section "Discarded-path unit"): 25 with 256-QAM and K above 4, else 18.
  localparam int unsigned LIST_MAX = ((MOD_MAX == MOD_QAM256) && (K_MAX > 4)) ? 25 : 18;
  localparam int unsigned LAST_ST = KB_STAGES - 1;
  // Slices between the last DP stage and the completion: the highest fill level over every lane
  // test (4, both parameter sets) plus one, as the stages' queues (vtm_dp_stage); was 8.
  localparam int unsigned FIN_DEPTH = 5;

  if ((K_MAX < 2) || (K_MAX > K_LIMIT)) begin : gen_k_check
    $error("vtm_dp_unit: K_MAX must be 2 .. K_LIMIT");
  end
  if (LIST_MAX > DP_LIST_MAX) begin : gen_list_check
    $error("vtm_dp_unit: the list bound exceeds DP_LIST_MAX");
  end

  // Stage 0 is level 1 for every vector that reaches it.
  assign lvl_dp_ctx_ready_o[0] = 1'b1;
  assign lvl_dp_kb_ready_o[0]  = 1'b1;
  assign lvl_dp_dp_ready_o[0]  = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // DP stages; list[st] is the output of stage st (list[0] is empty).
  // ---------------------------------------------------------------------------------------------
  // The first stage's input list (list[0]) is always empty; only the last stage's slice is read.
  // verilator lint_off UNUSEDSIGNAL
  logic           [KB_STAGES-1:0] lst_valid;
  logic           [KB_STAGES-1:0] lst_ready;
  vtm_dp_pair_t   [KB_STAGES-1:0] lst;
  logic           [KB_STAGES-1:0] slc_valid;
  logic           [KB_STAGES-1:0] slc_ready;
  vtm_dp_fslice_t [KB_STAGES-1:0] slc;
  // verilator lint_on UNUSEDSIGNAL
  logic                           fin_slc_ready;

  assign lst_valid[0] = 1'b0;
  assign lst[0]       = '0;

  assign slc_valid[0] = 1'b0;
  assign slc[0]       = '0;

  for (genvar st = 1; st < KB_STAGES; st++) begin : gen_stage
    vtm_dp_stage #(
        .ST       (st),
        .K_MAX    (K_MAX),
        .MOD_MAX  (MOD_MAX),
        .LIST_MAX (LIST_MAX),
        .FWD_SLICE(st == LAST_ST)
    ) u_stage (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ctx_valid_i  (lvl_dp_ctx_valid_i[st]),
        .ctx_ready_o  (lvl_dp_ctx_ready_o[st]),
        .ctx_i        (lvl_dp_ctx_i[st]),
        .kb_valid_i   (lvl_dp_kb_valid_i[st]),
        .kb_ready_o   (lvl_dp_kb_ready_o[st]),
        .kb_i         (lvl_dp_kb_i[st]),
        .dp_valid_i   (lvl_dp_dp_valid_i[st]),
        .dp_ready_o   (lvl_dp_dp_ready_o[st]),
        .dp_i         (lvl_dp_dp_i[st]),
        .prev_valid_i (lst_valid[st-1]),
        .prev_ready_o (lst_ready[st-1]),
        .prev_i       (lst[st-1]),
        .next_valid_o (lst_valid[st]),
        .next_ready_i (lst_ready[st]),
        .next_o       (lst[st]),
        .slice_valid_o(slc_valid[st]),
        .slice_ready_i(slc_ready[st]),
        .slice_o      (slc[st])
    );

    assign slc_ready[st] = (st == LAST_ST) ? fin_slc_ready : 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Completion by the last level (row 0, real part), then the sorter.
  // ---------------------------------------------------------------------------------------------
  logic                                     fs_valid;
  logic                                     fs_pop;
  vtm_dp_fslice_t                           fs;
  // verilator lint_off UNUSEDSIGNAL
  logic           [$clog2(FIN_DEPTH+1)-1:0] fin_slc_count;
  // verilator lint_on UNUSEDSIGNAL
  vtm_rmat_t                                fs_r;
  vtm_zvec_t                                fs_z;
  vtm_kb_row_t                              fs_row;
  logic                                     zf_in_valid;
  logic                                     zf_in_ready;
  logic                                     zf_out_valid;
  logic                                     zf_out_ready;
  vtm_dp_pair_t                             zf_out;
  // The completion's tap is not needed at the last level (the sorter takes the output): its
  // ready is tied to 1 and its outputs are left unread.
  logic                                     fin_tap_valid;
  vtm_dp_pair_t                             fin_tap;

  // Values no logic reads (the FIFO fill levels, for the bound checker); slang exempts the name _
  // from its unused checks.
  // verilator lint_off UNUSEDSIGNAL
  logic                                     _;
  // verilator lint_on UNUSEDSIGNAL

  assign _ = ^{fin_slc_count, fin_tap_valid, fin_tap};

  vtm_fifo #(
      .WIDTH($bits(vtm_dp_fslice_t)),
      .DEPTH(FIN_DEPTH)
  ) u_fin_slc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (slc_valid[LAST_ST]),
      .in_ready_o (fin_slc_ready),
      .in_data_i  (slc[LAST_ST]),
      .out_valid_o(fs_valid),
      .out_ready_i(fs_pop),
      .out_data_o (fs),
      .count_o    (fin_slc_count)
  );

  assign zf_in_valid        = fs_valid & lst_valid[LAST_ST];
  assign lst_ready[LAST_ST] = fs_valid & zf_in_ready;
  assign fs_pop             = zf_in_valid & zf_in_ready & lst[LAST_ST].last;

  // The slice as the row setup reads it: row 0 of R (columns already masked by NT) and Re z[0].
  always_comb begin
    fs_r                = '0;
    fs_z                = '0;
    fs_r[0][0].re       = signed'({1'b0, fs.d});
    fs_r[0][NT_MAX-1:1] = fs.r;
    fs_z[0].re          = fs.zp;
  end

  vtm_kb_row #(
      .ROW     (0),
      .IS_IM   (1'b0),
      .DMUL_ALL(1'b0)   // the completion makes its multiples of d itself
  ) u_fin_row (
      .r_i   (fs_r),
      .z_i   (fs_z),
      .nt_i  (NT_W'(NT_MAX)),
      .modu_i(fs.modu),
      .row_o (fs_row)
  );

  vtm_dp_zf #(
      .ROW    (0),
      .IS_IM  (1'b0),
      .MOD_MAX(MOD_MAX)
  ) u_fin_zf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (zf_in_valid),
      .in_ready_o (zf_in_ready),
      .in_pair_i  (lst[LAST_ST]),
      .row_i      (fs_row),
      .out_valid_o(zf_out_valid),
      .out_ready_i(zf_out_ready),
      .out_pair_o (zf_out),
      .tap_valid_o(fin_tap_valid),
      .tap_ready_i(1'b1),
      .tap_pair_o (fin_tap)
  );

  vtm_dp_sort #(
      .LIST_MAX(LIST_MAX)
  ) u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (zf_out_valid),
      .in_ready_o (zf_out_ready),
      .in_i       (zf_out),
      .out_valid_o(dp_llr_cdp_valid_o),
      .out_ready_i(dp_llr_cdp_ready_i),
      .out_o      (dp_llr_cdp_o)
  );

endmodule
