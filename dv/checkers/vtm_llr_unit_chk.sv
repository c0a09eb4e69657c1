// vtm_llr_unit_chk: concurrent assertions on vtm_llr_unit, bound into every instance.
// Function: handshake rules (vtm_hs_chk) on the context, path and DP inputs and on the output
//   (data and survivor list); the paths (out of the unit's input register) belong to the context
//   at the head of the FC queue; a loop starts (a registered decision) only when the sorter
//   offers a vector, a context waits, the loop is idle and its bank free, with no hand-over pair
//   of the earlier vector still to be filled in; at most one loop takes a sorter pair per cycle
//   (and only while one is offered); a bank is taken (registered) only when complete, into a
//   free fill register, with room in the survivor queue; the fill hands a result (registered)
//   to the LLR block only when it holds a complete one and the LLR block has room; the DP
//   transfers of a vector carry one vid and are joined with the bank of that vector; a bank's
//   first announcement is the first path its compact table took at the start; the output joins
//   a tag and an LLR result of the same vector and has its survivor list; dp_used <=
//   relaxed_fills <= LLR_PER_VEC_MAX.
module vtm_llr_unit_chk
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
  import vtm_llr_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 lvl_llr_ctx_valid_i,
    input logic                                 lvl_llr_ctx_ready_o,
    input vtm_lane_ctx_t                        lvl_llr_ctx_i,
    input logic                                 lvl_llr_kb_valid_i,
    input logic                                 lvl_llr_kb_ready_o,
    input vtm_lane_kb_t                         lvl_llr_kb_i,
    input logic                                 dp_llr_cdp_valid_i,
    input logic                                 dp_llr_cdp_ready_o,
    input vtm_lane_cdp_t                        dp_llr_cdp_i,
    input logic                                 llr_rob_valid_o,
    input logic                                 llr_rob_ready_i,
    input vtm_lane_out_t                        llr_rob_data_o,
    input vtm_llr_surv_t                        llr_cap_surv_o,
    // Internal: the paths out of the input register, FC queue head, loops and banks, relaxed
    // fill, output join
    input logic                                 kbr_valid,
    input logic                                 kbr_ready,
    input logic          [VID_W-1:0]            kbr_vid,
    input logic                                 row_valid,
    input logic          [VID_W-1:0]            row_vid,
    input logic                                 pair_valid,
    input logic                                 vec_valid,
    input logic          [      1:0]            loop_busy,
    input logic          [      1:0]            hor_valid,
    input logic          [      1:0]            take,
    input logic          [      1:0]            start,
    input logic          [      1:0]            bank_free,
    input logic          [      1:0]            bank_done,
    input logic          [      1:0]            bank_take,
    input logic                                 cdp_fire,
    input logic                                 cdp_first,
    input logic          [VID_W-1:0]            dp_vid,
    input logic                                 dp_join,
    input logic          [VID_W-1:0]            fill_vid,
    input logic                                 fill_take,
    input logic                                 fill_idle,
    input logic                                 fill_ready,
    input logic                                 surv_in_ready,
    input logic          [      1:0]            bank_first,
    input vtm_lane_kb_t  [      1:0]            ann,
    input vtm_mod_e      [      1:0]            bank_modu,
    input logic          [      1:0][PED_W-1:0] bank_ml_ped,
    input logic          [      1:0][QBITS-1:0] bank_ml_bit,
    input logic                                 res_valid,
    input logic                                 res_ready,
    input logic                                 tag_pop,
    input logic          [VID_W-1:0]            tag_vid,
    input logic          [VID_W-1:0]            asm_vid,
    input logic                                 surv_valid
);

  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_ctx_t))
  ) u_ctx_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lvl_llr_ctx_valid_i),
      .ready_i(lvl_llr_ctx_ready_o),
      .data_i (lvl_llr_ctx_i)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_kb_t))
  ) u_kb_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lvl_llr_kb_valid_i),
      .ready_i(lvl_llr_kb_ready_o),
      .data_i (lvl_llr_kb_i)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_cdp_t))
  ) u_cdp_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(dp_llr_cdp_valid_i),
      .ready_i(dp_llr_cdp_ready_o),
      .data_i (dp_llr_cdp_i)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_out_t) + $bits(vtm_llr_surv_t))
  ) u_out_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(llr_rob_valid_o),
      .ready_i(llr_rob_ready_i),
      .data_i ({llr_rob_data_o, llr_cap_surv_o})
  );

  a_kb_vid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kbr_valid && kbr_ready |-> row_valid && (kbr_vid == row_vid))
  else $error("%m: path of another vector than the FC queue head");

  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      take
  ) && ((take == '0) || pair_valid))
  else $error("%m: sorter pair taken by two loops or while not offered");

  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      start
  ) && ((start & ~bank_free) == '0))
  else $error("%m: loop started without a free bank");

  a_start_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (start != '0) |-> pair_valid && vec_valid && ((start & (loop_busy | hor_valid)) == '0))
  else $error("%m: loop started without a sorter vector or a context, or while busy");

  a_fill_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_take |-> fill_idle && surv_in_ready)
  else $error("%m: bank taken into a busy fill register or a full survivor queue");

  a_res_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid |-> fill_ready && res_ready)
  else $error("%m: result handed to the LLR block while incomplete or without room");

  a_take_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      bank_take
  ) && ((bank_take & ~bank_done) == '0))
  else $error("%m: bank taken before it is complete");

  a_cdp_vid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cdp_fire && !cdp_first |-> (dp_llr_cdp_i.vid == dp_vid))
  else $error("%m: DP transfers of one vector with different vids");

  a_join_dp_vid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_join |-> (dp_vid == fill_vid))
  else $error("%m: relaxed fill joins a bank with the DPs of another vector");

  // The compact table (vtm_llr_pkg) keeps the entry of the first path's value once for all
  // bits; it equals the specification's table only if the first announcement of a bank is the
  // path its table took at the start (the head of the hand-over): same PED, same bit values.
  for (genvar b = 0; b < 2; b++) begin : gen_first
    logic [QBITS-1:0] ann_bit;

    assign ann_bit = occ_bits(path_occ(ann[b].path.sym, bank_modu[b]));

    a_first_path :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_first[b] |-> (ann[b].path.ped == bank_ml_ped[b]) && (ann_bit == bank_ml_bit[b]))
    else $error("%m: first announcement differs from the first path of the bank's table");
  end

  a_join_vid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_pop |-> (tag_vid == asm_vid))
  else $error("%m: output joins the tag and the LLRs of different vectors");

  a_out_surv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) llr_rob_valid_o |-> surv_valid)
  else $error("%m: output without its survivor list");

  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llr_rob_valid_o |-> (llr_rob_data_o.dp_used <= llr_rob_data_o.relaxed_fills) &&
      (32'(llr_rob_data_o.relaxed_fills) <= LLR_PER_VEC_MAX))
  else $error("%m: counters out of range");

endmodule
