// vtm_dbg_chk: concurrent assertions on vtm_dbg, bound into every instance (vtm_dbg_bind.sv).
// Function: an errored register answer carries read data 0; the occupancy trackers of the event
//   block never count a delivery without a holding (an RLAST without an outstanding read burst,
//   a B without a write burst, a tile or vector leaving a unit that holds none, a z vector
//   leaving a rotation replay that holds no y vector) and never pass the number of AXI IDs; the
//   counters hold while RUN is 0 and the cycle counter counts by one while RUN is 1; the trace
//   fill count stays within DEPTH and equals the write pointer until the trace wraps, the
//   trace-full event is a single-cycle pulse, the queue grant is one-hot or zero, the
//   dropped-event count never decreases except by CLEAR; the capture states ARMED, PENDING and
//   DONE are exclusive.
module vtm_dbg_chk
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_dbg_pkg::*;
#(
    parameter  int unsigned NUM_QR      = 2,
    parameter  int unsigned NUM_LANES   = 4,
    parameter  int unsigned NCLS        = 10,
    parameter  int unsigned TRACE_DEPTH = 2048,
    localparam int          PtrW        = $clog2(TRACE_DEPTH)
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    // Register answer
    input logic                                                   cdc_regs_req_valid_i,
    input logic         [                     1:0]                win,
    input vtm_reg_rsp_t                                           dbg_regs_rsp_o,
    // Event block
    input logic                                                   r_last_take,
    input logic                                                   b_take,
    input logic         [              NUM_QR-1:0]                tb_out_tile,
    input logic         [              NUM_QR-1:0]                tb_y_out_tile,
    input logic         [              NUM_QR-1:0]                qr_out_tile,
    input logic         [              NUM_QR-1:0]                rep_out_take,
    input logic         [           NUM_LANES-1:0]                lane_out_take,
    input logic         [$clog2(AXI_RD_IDS+1)-1:0]                rd_out_q,
    input logic         [$clog2(AXI_WR_IDS+1)-1:0]                wr_out_q,
    input logic         [              NUM_QR-1:0]                tb_busy,
    input logic         [              NUM_QR-1:0]                qr_busy,
    input logic         [              NUM_QR-1:0]                rep_busy,
    input logic         [           NUM_LANES-1:0]                lane_busy,
    // Counter bank
    input logic                                                   run_q,
    input logic                                                   cnt_clear,
    input logic         [             CNT_NUM-1:0]                cnt_wr,
    input logic         [             CNT_NUM-1:0][CNT_WIDTH-1:0] cnt_q,
    input logic         [             CNT_NUM-1:0][CNT_INC_W-1:0] cnt_inc,
    // Trace
    input logic                                                   trc_clear,
    input logic                                                   trc_wrapped_q,
    input logic         [                PtrW-1:0]                trc_wptr_q,
    input logic         [                  PtrW:0]                trc_count_q,
    input logic         [                    31:0]                trc_dropped_q,
    input logic                                                   trace_full_o,
    input logic         [                NCLS-1:0]                trc_grant,
    // Capture
    input logic                                                   cap_armed_q,
    input logic                                                   cap_pending_q,
    input logic                                                   cap_done_q
);

  localparam logic [PtrW:0] Depth = (PtrW + 1)'(TRACE_DEPTH);

  a_err_data_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cdc_regs_req_valid_i && (win != 2'd0)) |=> !dbg_regs_rsp_o.slverr ||
      (dbg_regs_rsp_o.rdata == '0))
  else $error("%m: error answer with read data");

  a_rlast_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_last_take |-> (rd_out_q != '0))
  else $error("%m: RLAST taken with no read burst outstanding");

  a_b_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> (wr_out_q != '0))
  else $error("%m: B taken with no write burst outstanding");

  a_rd_ids :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_out_q) <= AXI_RD_IDS)
  else $error("%m: more read bursts outstanding than read IDs");

  a_wr_ids :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_out_q) <= AXI_WR_IDS)
  else $error("%m: more write bursts outstanding than write IDs");

  for (genvar e = 0; e < NUM_QR; e++) begin : gen_engine
    a_tb_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (tb_out_tile[e] || tb_y_out_tile[e]) |-> tb_busy[e])
    else $error("%m: engine %0d: tile left a tile buffer that holds none", e);

    a_qr_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) qr_out_tile[e] |-> qr_busy[e])
    else $error("%m: engine %0d: tile left a QR engine that holds none", e);

    a_rep_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rep_out_take[e] |-> rep_busy[e])
    else $error("%m: engine %0d: z vector left a rotation replay that holds no y vector", e);
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    a_lane_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_out_take[l] |-> lane_busy[l])
    else $error("%m: lane %0d: vector left a lane that holds none", l);
  end

  a_cnt_freeze :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!run_q && !cnt_clear && (cnt_wr == '0)) |=> (cnt_q == $past(
      cnt_q
  )))
  else $error("%m: a counter changed while frozen");

  a_cycles_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_q && !cnt_clear && !cnt_wr[CNT_CYCLES] && (cnt_inc[CNT_CYCLES] == CNT_INC_W'(1))) |=>
      (cnt_q[CNT_CYCLES] == $past(
      cnt_q[CNT_CYCLES]
  ) + CNT_WIDTH'(1)))
  else $error("%m: the cycle counter did not count by one");

  a_trc_count_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trc_count_q <= Depth)
  else $error("%m: trace fill count above DEPTH");

  a_trc_wptr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !trc_wrapped_q |-> (trc_count_q[PtrW-1:0] == trc_wptr_q))
  else $error("%m: trace write pointer differs from the fill count before wrapping");

  a_trc_full_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trace_full_o |=> !trace_full_o)
  else $error("%m: trace-full event longer than one cycle");

  a_trc_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(trc_grant))
  else $error("%m: trace queue grant not one-hot");

  a_trc_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !trc_clear |=> (trc_dropped_q >= $past(
      trc_dropped_q
  )))
  else $error("%m: dropped-event count decreased");

  a_cap_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {cap_armed_q, cap_pending_q, cap_done_q}
  ))
  else $error("%m: capture ARMED, PENDING and DONE not exclusive");

endmodule
