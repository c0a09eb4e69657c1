// vtm_kb_level_chk: concurrent assertions on vtm_kb_level, bound into every instance
//   (dv/checkers/vtm_kb_level_bind.sv).
// Function: valid/ready rules on the stage's seven ports (vtm_hs_chk); the context queue's
//   counts; a context taken has no R or z bits outside the rows the queue keeps; parents belong
//   to the vector the FC block works on; the sorter offers a pair for as long as the NC loop's
//   hand-over lasts; the K-Best paths of a vector leave with ranks 0, 1, 2, ... and one level;
//   the DP store is loaded only when free. The sorter's and the NC loop's own properties are in
//   vtm_kb_sorter_chk and vtm_kb_nc_chk, bound to those modules.
module vtm_kb_level_chk
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX = 16,
    parameter int unsigned QD    = 4,
    // Bits of the packed R and z (kb_rz_pack) that the stage's queue keeps: rows 0 .. ROW
    parameter int unsigned RZ_BITS = RZ_PACK_W
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic                                clk_i,
    input logic                                rst_ni,
    // Ports
    input logic                                up_ctx_valid_i,
    input logic                                up_ctx_ready_o,
    input vtm_lane_ctx_t                       up_ctx_i,
    input logic                                up_kb_valid_i,
    input logic                                up_kb_ready_o,
    input vtm_lane_kb_t                        up_kb_i,
    input logic                                dn_ctx_valid_o,
    input logic                                dn_ctx_ready_i,
    input vtm_lane_ctx_t                       dn_ctx_o,
    input logic                                dn_kb_valid_o,
    input logic                                dn_kb_ready_i,
    input vtm_lane_kb_t                        dn_kb_o,
    input logic                                lvl_dp_ctx_valid_o,
    input logic                                lvl_dp_ctx_ready_i,
    input vtm_lane_dp_ctx_t                    lvl_dp_ctx_o,
    input logic                                lvl_dp_kb_valid_o,
    input logic                                lvl_dp_kb_ready_i,
    input vtm_lane_kb_t                        lvl_dp_kb_o,
    input logic                                lvl_dp_dp_valid_o,
    input logic                                lvl_dp_dp_ready_i,
    input vtm_lane_dp_t                        lvl_dp_dp_o,
    // Context queue
    input logic             [$clog2(QD+1)-1:0] q_cnt,
    input logic             [$clog2(QD+1)-1:0] q_fc_cnt,
    input logic             [       VID_W-1:0] q_fc_vid,
    // NC loop's hand-over state
    input logic                                nc_run,
    input logic                                nc_ho,
    input logic                                srt_pair_valid,
    input logic                                dp_load,
    input logic                                dpq_free
    // verilator lint_on UNUSEDSIGNAL
);

  // ---------------------------------------------------------------------------------------------
  // Handshakes.
  // ---------------------------------------------------------------------------------------------
  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_ctx_t))
  ) u_up_ctx_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(up_ctx_valid_i),
      .ready_i(up_ctx_ready_o),
      .data_i (up_ctx_i)
  );
  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_kb_t))
  ) u_up_kb_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(up_kb_valid_i),
      .ready_i(up_kb_ready_o),
      .data_i (up_kb_i)
  );
  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_ctx_t))
  ) u_dn_ctx_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(dn_ctx_valid_o),
      .ready_i(dn_ctx_ready_i),
      .data_i (dn_ctx_o)
  );
  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_kb_t))
  ) u_dn_kb_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(dn_kb_valid_o),
      .ready_i(dn_kb_ready_i),
      .data_i (dn_kb_o)
  );
  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_dp_ctx_t))
  ) u_dp_ctx_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lvl_dp_ctx_valid_o),
      .ready_i(lvl_dp_ctx_ready_i),
      .data_i (lvl_dp_ctx_o)
  );
  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_kb_t))
  ) u_dp_kb_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lvl_dp_kb_valid_o),
      .ready_i(lvl_dp_kb_ready_i),
      .data_i (lvl_dp_kb_o)
  );
  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_dp_t))
  ) u_dp_dp_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lvl_dp_dp_valid_o),
      .ready_i(lvl_dp_dp_ready_i),
      .data_i (lvl_dp_dp_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Context queue and parents.
  // ---------------------------------------------------------------------------------------------
  // The queue keeps only rows 0 .. ROW of R and z, without the entries the lane ignores: every
  // context taken must have nothing else (the stage above and the lane top drive those 0).
  logic ctx_rows_kept;

  always_comb begin
    vtm_kb_rz_t rz;
    rz = kb_rz_pack(up_ctx_i.r, up_ctx_i.z) & ((vtm_kb_rz_t'(1) << RZ_BITS) - vtm_kb_rz_t'(1));
    ctx_rows_kept = (kb_rz_r(rz) == up_ctx_i.r) && (kb_rz_z(rz) == up_ctx_i.z);
  end

  a_ctx_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      up_ctx_valid_i && up_ctx_ready_o |-> ctx_rows_kept)
  else $error("%m: context %0d has R or z entries outside rows 0 .. ROW's kept part", up_ctx_i.vid);

  a_q_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (q_cnt <= QD) && (q_fc_cnt <= q_cnt))
  else $error("%m: context queue counts %0d / %0d", q_cnt, q_fc_cnt);

  a_parent_vid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      up_kb_valid_i && up_kb_ready_o |-> up_kb_i.vid == q_fc_vid)
  else $error("%m: parent of vector %0d taken for vector %0d", up_kb_i.vid, q_fc_vid);

  // ---------------------------------------------------------------------------------------------
  // Hand-over between the sorter and the NC loop.
  // ---------------------------------------------------------------------------------------------
  a_nc_ho_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nc_run && nc_ho |-> srt_pair_valid)
  else $error("%m: hand-over in progress without a pair");

  a_dp_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_load |-> dpq_free)
  else $error("%m: DP store loaded while busy");

  // ---------------------------------------------------------------------------------------------
  // K-Best paths leave with ranks 0, 1, 2, ... of one vector and level.
  // ---------------------------------------------------------------------------------------------
  logic [RANK_W-1:0] exp_rank_q;
  logic [ VID_W-1:0] cur_vid_q;
  logic [ LVL_W-1:0] cur_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_rank_q  <= '0;
      cur_vid_q   <= '0;
      cur_level_q <= '0;
    end else if (dn_kb_valid_o && dn_kb_ready_i) begin
      exp_rank_q  <= dn_kb_o.last ? '0 : exp_rank_q + RANK_W'(1);
      cur_vid_q   <= dn_kb_o.vid;
      cur_level_q <= dn_kb_o.level;
    end
  end

  a_kb_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dn_kb_valid_o |-> dn_kb_o.rank == exp_rank_q)
  else $error("%m: K-Best path rank %0d, expected %0d", dn_kb_o.rank, exp_rank_q);

  a_kb_same_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dn_kb_valid_o && (exp_rank_q != '0) |->
      (dn_kb_o.vid == cur_vid_q) && (dn_kb_o.level == cur_level_q))
  else $error("%m: K-Best paths of one list from two vectors or levels");

  a_kb_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dn_kb_valid_o |-> dn_kb_o.level != '0)
  else $error("%m: K-Best path with level 0");

endmodule
