// vtm_dp_unit_chk: concurrent assertions on vtm_dp_unit, bound into every instance.
// Function: handshake rules (vtm_hs_chk) on the three input streams of every DP stage, on the
//   lists between the stages and on the output; stage 0 never offers anything; list transfers
//   carry valid 2'b00, 2'b01 or 2'b11, and only a vector's last transfer has fewer than two
//   entries; a vector's list never exceeds the store (LIST_MAX); discarded paths of a vector
//   arrive with idx 0, 1, 2, ... and at most K_MAX-1 of them; the output is sorted by
//   (PED, DP id) within each vector, DP ids are below LIST_MAX and one vector's transfers carry
//   one vid; no path that enters a stage has a symbol decided below the stage's level, and each
//   has the symbols of its own level's row: a K-Best or discarded path of the stage's level has
//   the stage's symbol (and, on a real row, the imaginary one decided a level above), a list
//   entry completed to the level above has the symbol of that level (the lowest decided one);
//   the last stage's list (to the completion at the last level) likewise.
module vtm_dp_unit_chk
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
#(
    parameter int unsigned K_MAX    = 16,
    parameter int unsigned LIST_MAX = 25
) (
    // Index 0 of the stage arrays is checked for idleness only.
    // verilator lint_off UNUSEDSIGNAL
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic             [KB_STAGES-1:0] lvl_dp_ctx_valid_i,
    input logic             [KB_STAGES-1:0] lvl_dp_ctx_ready_o,
    input vtm_lane_dp_ctx_t [KB_STAGES-1:0] lvl_dp_ctx_i,
    input logic             [KB_STAGES-1:0] lvl_dp_kb_valid_i,
    input logic             [KB_STAGES-1:0] lvl_dp_kb_ready_o,
    input vtm_lane_kb_t     [KB_STAGES-1:0] lvl_dp_kb_i,
    input logic             [KB_STAGES-1:0] lvl_dp_dp_valid_i,
    input logic             [KB_STAGES-1:0] lvl_dp_dp_ready_o,
    input vtm_lane_dp_t     [KB_STAGES-1:0] lvl_dp_dp_i,
    input logic                             dp_llr_cdp_valid_o,
    input logic                             dp_llr_cdp_ready_i,
    input vtm_lane_cdp_t                    dp_llr_cdp_o,
    // Internal: the list each DP stage passes on (index = stage)
    input logic             [KB_STAGES-1:0] lst_valid,
    input logic             [KB_STAGES-1:0] lst_ready,
    input vtm_dp_pair_t     [KB_STAGES-1:0] lst,
    // Internal: DP id of the output's second entry (the sorter's list)
    input logic             [  DP_ID_W-1:0] cdp_id1
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned CW = $clog2(DP_LIST_MAX + 3);

  // ---------------------------------------------------------------------------------------------
  // Handshakes.
  // ---------------------------------------------------------------------------------------------
  for (genvar st = 1; st < KB_STAGES; st++) begin : gen_hs
    vtm_hs_chk #(
        .WIDTH($bits(vtm_lane_dp_ctx_t))
    ) u_ctx_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lvl_dp_ctx_valid_i[st]),
        .ready_i(lvl_dp_ctx_ready_o[st]),
        .data_i (lvl_dp_ctx_i[st])
    );
    vtm_hs_chk #(
        .WIDTH($bits(vtm_lane_kb_t))
    ) u_kb_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lvl_dp_kb_valid_i[st]),
        .ready_i(lvl_dp_kb_ready_o[st]),
        .data_i (lvl_dp_kb_i[st])
    );
    vtm_hs_chk #(
        .WIDTH($bits(vtm_lane_dp_t))
    ) u_dp_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lvl_dp_dp_valid_i[st]),
        .ready_i(lvl_dp_dp_ready_o[st]),
        .data_i (lvl_dp_dp_i[st])
    );
    vtm_hs_chk #(
        .WIDTH($bits(vtm_dp_pair_t))
    ) u_lst_hs (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lst_valid[st]),
        .ready_i(lst_ready[st]),
        .data_i (lst[st])
    );

    // List transfers: full pairs except the vector's last; never more than LIST_MAX entries.
    logic [CW-1:0] lst_cnt_q;
    logic [CW-1:0] lst_cnt_d;
    assign lst_cnt_d = lst_cnt_q + CW'(lst[st].valid[0]) + CW'(lst[st].valid[1]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lst_cnt_q <= '0;
      end else if (lst_valid[st] && lst_ready[st]) begin
        lst_cnt_q <= lst[st].last ? '0 : lst_cnt_d;
      end
    end

    a_lst_enc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lst_valid[st] |-> (lst[st].valid != 2'b10) && ((lst[st].valid == 2'b11) || lst[st].last))
    else $error("%m: list transfer with a bad valid field");

    a_lst_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lst_valid[st] |-> (lst_cnt_d <= CW'(LIST_MAX)))
    else $error("%m: a vector's chosen-DP list exceeds LIST_MAX");

    // Undecided layers: the stage works on complex row ROW (its imaginary row for even st), so
    // no K-Best or discarded path of its level, nor any entry of the list completed to the
    // level above, has a symbol below layer ROW; on the imaginary row the real part of layer
    // ROW is open too. The stage's queues do not store those fields.
    localparam int unsigned ROW = NT_MAX - 1 - st / 2;
    localparam bit IS_IM = ((st % 2) == 0);

    logic kb_low_zero;
    logic dp_low_zero;
    logic lst_low_zero;

    always_comb begin
      kb_low_zero  = 1'b1;
      dp_low_zero  = !IS_IM || (lvl_dp_dp_i[st].path.sym[ROW].re == '0);
      lst_low_zero = 1'b1;
      for (int unsigned j = 0; j + 1 <= ROW; j++) begin
        kb_low_zero = kb_low_zero && (lvl_dp_kb_i[st].path.sym[j] == '0);
        dp_low_zero = dp_low_zero && (lvl_dp_dp_i[st].path.sym[j] == '0);
      end
      for (int unsigned e = 0; e < 2; e++) begin
        if (lst[st-1].valid[e]) begin
          if (IS_IM) begin
            lst_low_zero = lst_low_zero && (lst[st-1].path[e].sym[ROW] == '0);
          end else begin
            lst_low_zero = lst_low_zero && (lst[st-1].path[e].sym[ROW].re == '0);
          end
          for (int unsigned j = 0; j + 1 <= ROW; j++) begin
            lst_low_zero = lst_low_zero && (lst[st-1].path[e].sym[j] == '0);
          end
        end
      end
    end

    // The row itself: a decided symbol is odd (0 = not decided). Every path of the stage's level
    // has the symbol the level decides (layer ROW's imaginary part on the imaginary row, both
    // parts on the real row); every entry of the list completed to the level above has that
    // level's symbol (layer ROW+1's real part when the stage is on an imaginary row, else layer
    // ROW's imaginary part). Levels below 1 never reach a DP stage, so the row is always one of
    // the vector's layers.
    localparam int unsigned ROW_UP = IS_IM ? ROW + 1 : ROW;  // row of the level above
    logic kb_row_set;
    logic dp_row_set;
    logic lst_row_set;

    always_comb begin
      kb_row_set  = lvl_dp_kb_i[st].path.sym[ROW].im[0]
                    && (IS_IM || lvl_dp_kb_i[st].path.sym[ROW].re[0]);
      dp_row_set  = lvl_dp_dp_i[st].path.sym[ROW].im[0]
                    && (IS_IM || lvl_dp_dp_i[st].path.sym[ROW].re[0]);
      lst_row_set = 1'b1;
      for (int unsigned e = 0; e < 2; e++) begin
        if (lst[st-1].valid[e]) begin
          if (IS_IM) begin
            lst_row_set = lst_row_set && lst[st-1].path[e].sym[ROW_UP].re[0];
          end else begin
            lst_row_set = lst_row_set && lst[st-1].path[e].sym[ROW].im[0];
          end
        end
      end
    end

    a_kb_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lvl_dp_kb_valid_i[st] |-> kb_row_set)
    else $error("%m: K-Best path without the symbol of the stage's level");

    a_dp_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lvl_dp_dp_valid_i[st] |-> dp_row_set)
    else $error("%m: discarded path without the symbol of the stage's level");

    a_lst_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lst_valid[st-1] |-> lst_row_set)
    else $error("%m: list entry without the symbol of the level above the stage");

    a_kb_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lvl_dp_kb_valid_i[st] |-> kb_low_zero)
    else $error("%m: K-Best path with a symbol decided below the stage's row");

    a_dp_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lvl_dp_dp_valid_i[st] |-> dp_low_zero)
    else $error("%m: discarded path with a symbol decided below the stage's level");

    a_lst_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lst_valid[st-1] |-> lst_low_zero)
    else $error("%m: list entry with a symbol decided below the level above the stage");

    // Discarded paths of one vector: idx counts up from 0, at most K_MAX-1 of them.
    logic [RANK_W-1:0] dp_idx_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dp_idx_q <= '0;
      end else if (lvl_dp_dp_valid_i[st] && lvl_dp_dp_ready_o[st]) begin
        dp_idx_q <= lvl_dp_dp_i[st].last ? '0 : dp_idx_q + RANK_W'(1);
      end
    end

    a_dp_idx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lvl_dp_dp_valid_i[st] |->
        (lvl_dp_dp_i[st].idx == dp_idx_q) && (32'(dp_idx_q) < K_MAX - 1))
    else $error("%m: discarded path out of order or too many");
  end

  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_cdp_t))
  ) u_cdp_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(dp_llr_cdp_valid_o),
      .ready_i(dp_llr_cdp_ready_i),
      .data_i (dp_llr_cdp_o)
  );

  // The last stage's list, completed to its level (row 0, imaginary part: KB_STAGES-1 is even):
  // layer 0's imaginary part decided, its real part open.
  localparam int unsigned LastSt = KB_STAGES - 1;
  logic last_lst_row;

  always_comb begin
    last_lst_row = 1'b1;
    for (int unsigned e = 0; e < 2; e++) begin
      if (lst[LastSt].valid[e]) begin
        last_lst_row = last_lst_row && lst[LastSt].path[e].sym[0].im[0]
                       && (lst[LastSt].path[e].sym[0].re == '0);
      end
    end
  end

  a_last_lst_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lst_valid[LastSt] |-> last_lst_row)
  else $error("%m: last stage's list entry without layer 0's imaginary symbol, or with its real");

  a_stage0_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lvl_dp_ctx_valid_i[0] && !lvl_dp_kb_valid_i[0] && !lvl_dp_dp_valid_i[0])
  else $error("%m: stage 0 (always level 1) offered DP data");

  // ---------------------------------------------------------------------------------------------
  // Output order: ascending (PED, DP id) inside a vector.
  // ---------------------------------------------------------------------------------------------
  logic               cdp_mid_q;  // a vector's transfers have started
  logic [  PED_W-1:0] cdp_ped_q;  // PED of the previous transfer's last entry
  logic [DP_ID_W-1:0] cdp_id_q;  // DP id of the previous transfer's first entry
  logic [  VID_W-1:0] cdp_vid_q;
  logic               cdp_fire;
  logic [  PED_W-1:0] cdp_ped_last;

  assign cdp_fire = dp_llr_cdp_valid_o & dp_llr_cdp_ready_i;
  assign cdp_ped_last = dp_llr_cdp_o.valid[1] ? dp_llr_cdp_o.path[1].ped : dp_llr_cdp_o.path[0].ped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cdp_mid_q <= 1'b0;
      cdp_ped_q <= '0;
      cdp_id_q  <= '0;
      cdp_vid_q <= '0;
    end else if (cdp_fire) begin
      cdp_mid_q <= ~dp_llr_cdp_o.last;
      cdp_ped_q <= cdp_ped_last;
      cdp_id_q  <= dp_llr_cdp_o.valid[1] ? cdp_id1 : dp_llr_cdp_o.id0;
      cdp_vid_q <= dp_llr_cdp_o.vid;
    end
  end

  a_cdp_enc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_llr_cdp_valid_o |-> (dp_llr_cdp_o.valid != 2'b10) &&
      ((dp_llr_cdp_o.valid == 2'b11) || dp_llr_cdp_o.last))
  else $error("%m: DP output with a bad valid field");

  a_cdp_pair_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_llr_cdp_valid_o && (dp_llr_cdp_o.valid == 2'b11) |->
      ((dp_llr_cdp_o.path[0].ped < dp_llr_cdp_o.path[1].ped) ||
       ((dp_llr_cdp_o.path[0].ped == dp_llr_cdp_o.path[1].ped) && (dp_llr_cdp_o.id0 < cdp_id1))))
  else $error("%m: DP output pair not in (PED, DP id) order");

  a_cdp_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_llr_cdp_valid_o && cdp_mid_q |->
      dp_llr_cdp_o.valid[0] && (dp_llr_cdp_o.vid == cdp_vid_q) &&
      ((cdp_ped_q < dp_llr_cdp_o.path[0].ped) ||
       ((cdp_ped_q == dp_llr_cdp_o.path[0].ped) && (cdp_id_q < dp_llr_cdp_o.id0))))
  else $error("%m: DP output not in (PED, DP id) order");

  a_cdp_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_llr_cdp_valid_o && dp_llr_cdp_o.valid[0] |-> (32'(dp_llr_cdp_o.id0) < LIST_MAX))
  else $error("%m: DP id out of range");

endmodule
