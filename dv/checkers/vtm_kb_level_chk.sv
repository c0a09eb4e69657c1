// vtm_kb_level_chk: concurrent assertions on vtm_kb_level, bound into every instance
//   (dv/checkers/vtm_kb_level_bind.sv).
// Function: valid/ready rules on the stage's seven ports (vtm_hs_chk); the context queue's
//   counts; parents belong to the vector the FC block works on; the sorter's list is sorted by
//   {PED, parent rank} within each of its two vectors and never over-full; the NC loop's list is
//   strictly sorted, the head never announces with a pending sibling, at most one sibling is in
//   flight per entry, a hand-over pair is there whenever the loop takes one, the merge places
//   its valid inputs on distinct positions 0 .. n-1 (one source per position), and the count of
//   announcements never passes K; the K-Best paths of a vector leave with ranks 0, 1, 2, ... and
//   one level; the DP store is loaded only when free.
module vtm_kb_level_chk
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX = 16,
    parameter int unsigned QD    = 4,
    parameter int unsigned NIN   = K_MAX + 2,
    parameter int unsigned SLEN  = K_MAX + 2,
    // Bits of the packed R and z (kb_rz_pack) that the stage's queue keeps: rows 0 .. ROW
    parameter int unsigned RZ_BITS = RZ_PACK_W
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    // Ports
    input logic                                                   up_ctx_valid_i,
    input logic                                                   up_ctx_ready_o,
    input vtm_lane_ctx_t                                          up_ctx_i,
    input logic                                                   up_kb_valid_i,
    input logic                                                   up_kb_ready_o,
    input vtm_lane_kb_t                                           up_kb_i,
    input logic                                                   dn_ctx_valid_o,
    input logic                                                   dn_ctx_ready_i,
    input vtm_lane_ctx_t                                          dn_ctx_o,
    input logic                                                   dn_kb_valid_o,
    input logic                                                   dn_kb_ready_i,
    input vtm_lane_kb_t                                           dn_kb_o,
    input logic                                                   lvl_dp_ctx_valid_o,
    input logic                                                   lvl_dp_ctx_ready_i,
    input vtm_lane_dp_ctx_t                                       lvl_dp_ctx_o,
    input logic                                                   lvl_dp_kb_valid_o,
    input logic                                                   lvl_dp_kb_ready_i,
    input vtm_lane_kb_t                                           lvl_dp_kb_o,
    input logic                                                   lvl_dp_dp_valid_o,
    input logic                                                   lvl_dp_dp_ready_i,
    input vtm_lane_dp_t                                           lvl_dp_dp_o,
    // Context queue
    input logic             [$clog2(QD+1)-1:0]                    q_cnt,
    input logic             [$clog2(QD+1)-1:0]                    q_fc_cnt,
    input logic             [       VID_W-1:0]                    q_fc_vid,
    // Sorter
    input vtm_kb_ent_t      [        SLEN-1:0]                    srt_list,
    input logic             [    KCNT_W+1-1:0]                    srt_n_a,
    input logic             [    KCNT_W+1-1:0]                    srt_n_b,
    // NC loop
    input vtm_kb_ent_t      [       K_MAX-1:0]                    nc_list,
    input logic             [      KCNT_W-1:0]                    nc_n,
    input logic                                                   nc_run,
    input logic                                                   nc_ho,
    input logic                                                   nc_ann,
    input logic                                                   nc_take,
    input logic                                                   nc_start,
    input logic             [         K_W-1:0]                    nc_ann_cnt,
    input logic             [         K_W-1:0]                    nc_k,
    input logic             [         NIN-1:0]                    nc_mrg_v,
    input logic             [         NIN-1:0][$clog2(NIN+1)-1:0] nc_mrg_pos,
    input logic             [      KCNT_W-1:0]                    nc_n_merged,
    input logic                                                   srt_pair_valid,
    input logic                                                   dp_load,
    input logic                                                   dpq_free
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned PW = $clog2(NIN + 1);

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
  // Sorter order invariant: A = entries 0 .. n_a-1, B = n_a .. n_a+n_b-1, each ascending.
  // ---------------------------------------------------------------------------------------------
  logic srt_sorted;
  logic nc_sorted;
  logic nc_pend_ok;
  logic mrg_onehot;

  always_comb begin
    srt_sorted = (32'(srt_n_a) + 32'(srt_n_b) <= SLEN) && (32'(srt_n_a) <= K_MAX);
    for (int unsigned i = 0; i + 1 < SLEN; i++) begin
      if ((i + 1 < 32'(srt_n_a) + 32'(srt_n_b)) && (i + 1 != 32'(srt_n_a))) begin
        if ({srt_list[i].ped, srt_list[i].rank} >= {srt_list[i+1].ped, srt_list[i+1].rank}) begin
          srt_sorted = 1'b0;
        end
      end
    end
  end

  a_sorter_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srt_sorted)
  else $error("%m: sorter list out of order or over-full");

  // ---------------------------------------------------------------------------------------------
  // NC loop.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    nc_sorted  = (32'(nc_n) <= K_MAX);
    nc_pend_ok = 1'b1;
    for (int unsigned i = 0; i < K_MAX; i++) begin
      if ((i + 1 < K_MAX) && (i + 1 < 32'(nc_n))) begin
        if ({nc_list[i].ped, nc_list[i].rank} >= {nc_list[i+1].ped, nc_list[i+1].rank}) begin
          nc_sorted = 1'b0;
        end
      end
      if (i < 32'(nc_n)) begin
        if ((nc_list[i].la[0].st == LA_PEND) && (nc_list[i].la[1].st == LA_PEND)) begin
          nc_pend_ok = 1'b0;
        end
        if ((nc_list[i].la[0].st == LA_NONE) && (nc_list[i].la[1].st != LA_NONE)) begin
          nc_pend_ok = 1'b0;
        end
      end
    end
  end

  // Every valid merge input on its own position, the positions exactly 0 .. n_merged-1.
  always_comb begin
    logic [NIN-1:0] hit;
    mrg_onehot = 1'b1;
    hit = '0;
    for (int unsigned x = 0; x < NIN; x++) begin
      if (nc_mrg_v[x]) begin
        if (nc_mrg_pos[x] >= PW'(nc_n_merged)) begin
          mrg_onehot = 1'b0;
        end else if (hit[nc_mrg_pos[x]]) begin
          mrg_onehot = 1'b0;
        end else begin
          hit[nc_mrg_pos[x]] = 1'b1;
        end
      end
    end
  end

  a_nc_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nc_sorted)
  else $error("%m: NC loop list out of order");

  a_nc_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nc_pend_ok)
  else $error("%m: NC loop entry with two pending siblings or a gap");

  a_nc_head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nc_ann |-> nc_list[0].la[0].st != LA_PEND)
  else $error("%m: announcement while the next sibling's PED is pending");

  a_nc_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nc_take |-> srt_pair_valid)
  else $error("%m: hand-over pair taken while the sorter offers none");

  a_nc_ho_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nc_run && nc_ho |-> srt_pair_valid)
  else $error("%m: hand-over in progress without a pair");

  a_nc_merge_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nc_ann |-> mrg_onehot)
  else $error("%m: merge positions collide or leave a gap");

  a_nc_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nc_run |-> nc_ann_cnt < nc_k)
  else $error("%m: more announcements than K");

  a_nc_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nc_start |-> !nc_run || nc_ann)
  else $error("%m: start while the loop is busy");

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
