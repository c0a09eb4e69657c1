// vtm_lane: one soft-output K-Best detection lane.
// Function: an input FIFO of IN_DEPTH vectors (credit based: lane_dist_credit_o pulses once per
//   popped entry), the KB_STAGES level stages (vtm_kb_level), the discarded-path unit
//   (vtm_dp_unit) beside them and the last-level/LLR unit (vtm_llr_unit), which also ORs the
//   kill mask bit of the vector's context into tag.killed at its output register. Every vector
//   enters stage 1 and passes the stages above its entry stage 2 (NT_MAX - NT) + 1, so vectors
//   stay in order; they leave in the order they arrived. The entries of R that the
//   specification says the lane ignores (below the diagonal, the imaginary part of the
//   diagonal) are not stored: the FIFO keeps R and z packed (kb_rz_pack).
// Latency: K + 6 cycles per level (K parents), from the FIFO pop to lane_rob_valid_o about
//   2 NT (K + 6) + 25 cycles for K >= 4 (about 201 at NT = 4, K = 16).
// Throughput: one vector every max(K, 4) cycles, except the DP-bound sizes of the
//   specification.
// Handshakes: dist_lane credit based (the distributor sends only with a credit: the FIFO never
//   refuses); lane_rob valid/ready with the survivor list beside it; two status levels for the
//   debug counters.
module vtm_lane
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_llr_pkg::*;
#(
    parameter int unsigned K_MAX    = 16,
    parameter vtm_mod_e    MOD_MAX  = MOD_QAM256,
    parameter int unsigned IN_DEPTH = 2
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Vectors from the distributor, credit based
    input  logic          dist_lane_valid_i,
    input  vtm_lane_in_t  dist_lane_data_i,
    output logic          lane_dist_credit_o,
    // Kill mask of the job contexts
    input  vtm_ctx_mask_t kill_mask_i,
    // LLRs to the output reorder
    output logic          lane_rob_valid_o,
    input  logic          lane_rob_ready_i,
    output vtm_lane_out_t lane_rob_data_o,
    // Final survivor list of the output vector, valid with lane_rob_valid_o (capture)
    output vtm_llr_surv_t lane_cap_surv_o,
    // Status for the debug counters (levels, combinational): first stage ready with the input
    // FIFO empty; a level stage held by the discarded-path unit
    output logic          lane_dbg_starved_o,
    output logic          lane_dbg_dp_hold_o
);

  if ((K_MAX < 2) || (K_MAX > K_LIMIT)) begin : gen_k_check
    $error("vtm_lane: K_MAX must be 2 .. K_LIMIT");
  end
  if (IN_DEPTH < 1) begin : gen_depth_check
    $error("vtm_lane: IN_DEPTH must be at least 1");
  end

  // ---------------------------------------------------------------------------------------------
  // Input FIFO and vector numbering.
  // ---------------------------------------------------------------------------------------------
  // Input FIFO entry: the vector with R and z packed.
  typedef struct packed {
    vtm_vec_tag_t    tag;
    vtm_det_params_t params;
    vtm_kb_rz_t      rz;
  } in_ent_t;

  in_ent_t                          in_packed;
  logic                             fifo_valid;
  in_ent_t                          fifo_data;
  logic                             fifo_pop;
  logic    [             VID_W-1:0] vid_q;
  logic                             credit_q;
  // The FIFO's ready (high whenever the distributor sends) and its fill level are observed by
  // the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic                             in_ready;
  logic    [$clog2(IN_DEPTH+1)-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    in_packed.tag    = dist_lane_data_i.tag;
    in_packed.params = dist_lane_data_i.params;
    in_packed.rz     = kb_rz_pack(dist_lane_data_i.r, dist_lane_data_i.z);
  end

  vtm_fifo #(
      .WIDTH($bits(in_ent_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dist_lane_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_packed),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_data),
      .count_o    (fifo_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Level stages; index st + 1 of the stage arrays is the output of stage st.
  // ---------------------------------------------------------------------------------------------
  logic             [  KB_STAGES:0] ctx_valid;
  logic             [  KB_STAGES:0] ctx_ready;
  vtm_lane_ctx_t    [  KB_STAGES:0] ctx;
  logic             [  KB_STAGES:0] kb_valid;
  // Stage 1 takes no parents: its up_kb_ready_o (kb_ready[0]) is not read.
  // verilator lint_off UNUSEDSIGNAL
  logic             [  KB_STAGES:0] kb_ready;
  // verilator lint_on UNUSEDSIGNAL
  vtm_lane_kb_t     [  KB_STAGES:0] kb;
  logic             [KB_STAGES-1:0] dpc_valid;
  logic             [KB_STAGES-1:0] dpc_ready;
  vtm_lane_dp_ctx_t [KB_STAGES-1:0] dpc;
  logic             [KB_STAGES-1:0] dpk_valid;
  logic             [KB_STAGES-1:0] dpk_ready;
  vtm_lane_kb_t     [KB_STAGES-1:0] dpk;
  logic             [KB_STAGES-1:0] dpd_valid;
  logic             [KB_STAGES-1:0] dpd_ready;
  vtm_lane_dp_t     [KB_STAGES-1:0] dpd;

  assign ctx_valid[0] = fifo_valid;
  assign fifo_pop     = fifo_valid & ctx_ready[0];

  always_comb begin
    ctx[0]        = '0;
    ctx[0].vid    = vid_q;
    ctx[0].tag    = fifo_data.tag;
    ctx[0].params = fifo_data.params;
    ctx[0].r      = kb_rz_r(fifo_data.rz);
    ctx[0].z      = kb_rz_z(fifo_data.rz);
  end

  // Stage 1 has no stage above it: no parents.
  assign kb_valid[0] = 1'b0;
  assign kb[0]       = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vid_q    <= '0;
      credit_q <= 1'b0;
    end else begin
      credit_q <= fifo_pop;
      if (fifo_pop) begin
        vid_q <= vid_q + VID_W'(1'b1);
      end
    end
  end

  assign lane_dist_credit_o = credit_q;

  for (genvar st = 0; st < KB_STAGES; st++) begin : gen_stage
    vtm_kb_level #(
        .ST     (st),
        .K_MAX  (K_MAX),
        .MOD_MAX(MOD_MAX)
    ) u_level (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .up_ctx_valid_i    (ctx_valid[st]),
        .up_ctx_ready_o    (ctx_ready[st]),
        .up_ctx_i          (ctx[st]),
        .up_kb_valid_i     (kb_valid[st]),
        .up_kb_ready_o     (kb_ready[st]),
        .up_kb_i           (kb[st]),
        .dn_ctx_valid_o    (ctx_valid[st+1]),
        .dn_ctx_ready_i    (ctx_ready[st+1]),
        .dn_ctx_o          (ctx[st+1]),
        .dn_kb_valid_o     (kb_valid[st+1]),
        .dn_kb_ready_i     (kb_ready[st+1]),
        .dn_kb_o           (kb[st+1]),
        .lvl_dp_ctx_valid_o(dpc_valid[st]),
        .lvl_dp_ctx_ready_i(dpc_ready[st]),
        .lvl_dp_ctx_o      (dpc[st]),
        .lvl_dp_kb_valid_o (dpk_valid[st]),
        .lvl_dp_kb_ready_i (dpk_ready[st]),
        .lvl_dp_kb_o       (dpk[st]),
        .lvl_dp_dp_valid_o (dpd_valid[st]),
        .lvl_dp_dp_ready_i (dpd_ready[st]),
        .lvl_dp_dp_o       (dpd[st])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Discarded-path unit and last-level/LLR unit.
  // ---------------------------------------------------------------------------------------------
  logic          cdp_valid;
  logic          cdp_ready;
  vtm_lane_cdp_t cdp;
  vtm_llr_surv_t surv;

  vtm_dp_unit #(
      .K_MAX  (K_MAX),
      .MOD_MAX(MOD_MAX)
  ) u_dp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lvl_dp_ctx_valid_i(dpc_valid),
      .lvl_dp_ctx_ready_o(dpc_ready),
      .lvl_dp_ctx_i      (dpc),
      .lvl_dp_kb_valid_i (dpk_valid),
      .lvl_dp_kb_ready_o (dpk_ready),
      .lvl_dp_kb_i       (dpk),
      .lvl_dp_dp_valid_i (dpd_valid),
      .lvl_dp_dp_ready_o (dpd_ready),
      .lvl_dp_dp_i       (dpd),
      .dp_llr_cdp_valid_o(cdp_valid),
      .dp_llr_cdp_ready_i(cdp_ready),
      .dp_llr_cdp_o      (cdp)
  );

  vtm_llr_unit #(
      .K_MAX  (K_MAX),
      .MOD_MAX(MOD_MAX)
  ) u_llr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .lvl_llr_ctx_valid_i(ctx_valid[KB_STAGES]),
      .lvl_llr_ctx_ready_o(ctx_ready[KB_STAGES]),
      .lvl_llr_ctx_i      (ctx[KB_STAGES]),
      .lvl_llr_kb_valid_i (kb_valid[KB_STAGES]),
      .lvl_llr_kb_ready_o (kb_ready[KB_STAGES]),
      .lvl_llr_kb_i       (kb[KB_STAGES]),
      .dp_llr_cdp_valid_i (cdp_valid),
      .dp_llr_cdp_ready_o (cdp_ready),
      .dp_llr_cdp_i       (cdp),
      .kill_mask_i        (kill_mask_i),
      .llr_rob_valid_o    (lane_rob_valid_o),
      .llr_rob_ready_i    (lane_rob_ready_i),
      .llr_rob_data_o     (lane_rob_data_o),
      .llr_cap_surv_o     (surv)
  );

  assign lane_cap_surv_o = surv;
  assign lane_dbg_starved_o = ~fifo_valid & ctx_ready[0];
  assign lane_dbg_dp_hold_o = ((dpc_valid & ~dpc_ready) != '0) | ((dpk_valid & ~dpk_ready) != '0) |
      ((dpd_valid & ~dpd_ready) != '0);

endmodule
