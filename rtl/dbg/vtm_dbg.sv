// vtm_dbg: debug and observability unit: performance counters, trace and capture.
// Function: observes the handshakes between the units and the few status outputs that units
//   drive for it (gathered by vtm_top into dbg_evt_i, with the tile headers, job events and
//   capture data beside it), counts per-unit busy and stall cycles, vectors, discarded paths used,
//   relaxed-rule fills, AXI beats and cycles (vtm_dbg_evt, vtm_dbg_cnt), records time-stamped
//   job and tile events in the trace RAM (vtm_dbg_trace) and freezes one chosen vector
//   (vtm_dbg_cap). It keeps the job tag of each job context, written when the job starts, for
//   the trace and the capture match. Register requests at and above 0x400 go to the block of
//   their window; the answer is that block's registered read data, selected here.
// Latency: register answers one cycle after the request (as vtm_regs); events reach the counters
//   two cycles and the trace RAM four cycles after they happen.
// Handshakes: observes only, never drives a ready or a credit: nothing here can hold the
//   datapath. Interrupt events are single-cycle pulses to vtm_regs.
module vtm_dbg
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_jm_pkg::*;
  import vtm_llr_pkg::*;
  import vtm_dbg_pkg::*;
#(
    parameter int unsigned NUM_QR      = 2,
    parameter int unsigned NUM_LANES   = 4,
    parameter int unsigned NUM_RINGS   = 8,
    parameter int unsigned K_MAX       = 16,
    parameter int unsigned AXI_DW      = 128,
    parameter int unsigned TRACE_DEPTH = 2048
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Register request (the one vtm_regs sees), answered in the next cycle
    input  logic                            cdc_regs_req_valid_i,
    input  vtm_reg_req_t                    cdc_regs_req_i,
    output vtm_reg_rsp_t                    dbg_regs_rsp_o,
    // Interrupt events to vtm_regs
    output logic                            dbg_regs_cnt_ovf_o,
    output logic                            dbg_regs_trace_full_o,
    // Observed handshakes and status levels (counter events, shared with the trace and the
    // capture): AXI, descriptor beats, tile commands, tile buffers, QR engines, rotation
    // replays, distributor and lanes
    input  vtm_dbg_evt_t                    dbg_evt_i,
    // Job manager: job events and ring states
    input  vtm_jm_dbg_evt_t [NUM_RINGS-1:0] jm_dbg_evt_i,
    input  vtm_ring_state_e [NUM_RINGS-1:0] jm_regs_ring_state_i,
    // Read DMA to job manager: descriptor beats (always accepted); only the ring, beat index
    // and the job tag word are used
    input  logic                            rd_jm_desc_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_desc_beat_t                  rd_jm_desc_beat_i,
    input  logic            [   AXI_DW-1:0] rd_jm_desc_data_i,
    // Tile headers: of the tile command (ring, ctx, vec_first used), of each QR engine's and
    // each rotation replay's output vector (ring, ctx, vec_first, group_last used)
    input  vtm_tile_hdr_t                   jm_tb_cmd_hdr_i,
    input  vtm_tile_hdr_t   [   NUM_QR-1:0] qr_dist_hdr_i,
    input  vtm_tile_hdr_t   [   NUM_QR-1:0] rep_dist_hdr_i,
    // verilator lint_on UNUSEDSIGNAL
    // Distributor to lanes: the vector; lanes to the output reorder: results, survivor lists
    input  vtm_lane_in_t                    dist_lane_data_i,
    input  vtm_lane_out_t   [NUM_LANES-1:0] lane_rob_data_i,
    input  vtm_llr_surv_t   [NUM_LANES-1:0] lane_cap_surv_i
);

  if (NUM_QR < 1 || NUM_QR > QR_LIMIT) begin : gen_qr_check
    $error("vtm_dbg: NUM_QR must be 1..QR_LIMIT");
  end
  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_rings_check
    $error("vtm_dbg: NUM_RINGS must be 1..RINGS_LIMIT");
  end
  if (AXI_DW != 64 && AXI_DW != 128) begin : gen_dw_check
    $error("vtm_dbg: AXI_DW must be 64 or 128");
  end

  localparam int unsigned ClsRep0 = TRC_CLS_QR0 + NUM_QR;
  localparam int unsigned ClsThr = vtm_trc_cls_throttle(NUM_QR);
  localparam int unsigned NCLS = ClsThr + 1;
  // The job tag word of a descriptor: its beat and bit position.
  localparam int unsigned TagBit = DW_JOB_TAG * 32;
  localparam logic [2:0] TagBeat = 3'(TagBit / AXI_DW);
  localparam int unsigned TagLsb = TagBit % AXI_DW;

  // ---------------------------------------------------------------------------------------------
  // Job tags: per job context, written when the job starts; per ring, the tag word of the
  // descriptor being read.
  // ---------------------------------------------------------------------------------------------
  logic [CTX_LIMIT-1:0][TRC_TAG_W-1:0] ctx_tag_q;
  logic [NUM_RINGS-1:0][TRC_TAG_W-1:0] desc_tag_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      if (jm_dbg_evt_i[r].start) begin
        ctx_tag_q[jm_dbg_evt_i[r].start_ctx] <= jm_dbg_evt_i[r].start_tag;
      end
      if (rd_jm_desc_valid_i && (rd_jm_desc_beat_i.beat == TagBeat) &&
          (32'(rd_jm_desc_beat_i.ring) == r)) begin
        desc_tag_q[r] <= rd_jm_desc_data_i[TagLsb+:TRC_TAG_W];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Trace events of this cycle, registered by class and source.
  // ---------------------------------------------------------------------------------------------
  logic            [     NCLS-1:0][NUM_RINGS-1:0] tv_d;
  vtm_trc_evt_t    [     NCLS-1:0][NUM_RINGS-1:0] te_d;
  logic            [     NCLS-1:0][NUM_RINGS-1:0] tv_q;
  vtm_trc_evt_t    [     NCLS-1:0][NUM_RINGS-1:0] te_q;
  vtm_ring_state_e [NUM_RINGS-1:0]                state_q;
  logic            [NUM_RINGS-1:0]                thr_q;
  logic            [   NUM_QR-1:0]                cmd_take;
  logic            [   NUM_QR-1:0]                qr_tile_out;
  logic            [   NUM_QR-1:0]                rep_group_done;
  logic            [NUM_LANES-1:0]                dist_lane_valid;
  logic            [NUM_LANES-1:0]                lane_rob_valid;
  logic            [NUM_LANES-1:0]                lane_rob_ready;

  // Handshakes of the cycle that the trace and the capture use. Group done (REP_DONE) is the
  // transfer out of the replay of the last vector of a group_last tile.
  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      cmd_take[e] = dbg_evt_i.eng[e].jm_tb_cmd_valid & dbg_evt_i.eng[e].jm_tb_cmd_ready;
      qr_tile_out[e] = dbg_evt_i.eng[e].qr_dist_valid & dbg_evt_i.eng[e].qr_dist_ready &
          dbg_evt_i.eng[e].qr_dist_last;
      rep_group_done[e] = dbg_evt_i.eng[e].rep_dist_valid & dbg_evt_i.eng[e].rep_dist_ready &
          dbg_evt_i.eng[e].rep_dist_last & rep_dist_hdr_i[e].group_last;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      dist_lane_valid[l] = dbg_evt_i.lane[l].dist_lane_valid;
      lane_rob_valid[l]  = dbg_evt_i.lane[l].lane_rob_valid;
      lane_rob_ready[l]  = dbg_evt_i.lane[l].lane_rob_ready;
    end
  end

  // Descriptor and tile events (one source each).
  always_comb begin
    tv_d = '0;
    te_d = '0;
    tv_d[TRC_CLS_DESC][0] = dbg_evt_i.desc_last;
    te_d[TRC_CLS_DESC][0].kind = TRC_KIND_DESC;
    te_d[TRC_CLS_DESC][0].ring = rd_jm_desc_beat_i.ring;
    te_d[TRC_CLS_DESC][0].tag = desc_tag_q[rd_jm_desc_beat_i.ring];
    tv_d[TRC_CLS_TILE][0] = (cmd_take != '0);
    te_d[TRC_CLS_TILE][0].kind = TRC_KIND_TILE;
    te_d[TRC_CLS_TILE][0].ring = jm_tb_cmd_hdr_i.ring;
    te_d[TRC_CLS_TILE][0].engine = (NUM_QR > 1) ? cmd_take[NUM_QR-1] : 1'b0;
    te_d[TRC_CLS_TILE][0].tag = ctx_tag_q[jm_tb_cmd_hdr_i.ctx];
    te_d[TRC_CLS_TILE][0].arg = jm_tb_cmd_hdr_i.vec_first;
    // Job events and ring state changes (one source per ring).
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      vtm_jm_dbg_evt_t j;
      j = jm_dbg_evt_i[r];
      tv_d[TRC_CLS_START][r] = j.start;
      te_d[TRC_CLS_START][r].kind = TRC_KIND_START;
      te_d[TRC_CLS_START][r].ring = RING_W'(r);
      te_d[TRC_CLS_START][r].tag = j.start_tag;
      te_d[TRC_CLS_START][r].arg = TRC_ARG_W'(j.start_ctx);
      tv_d[TRC_CLS_END][r] = j.done;
      te_d[TRC_CLS_END][r].kind = (j.done_status == ST_OK) ? TRC_KIND_DONE : TRC_KIND_ERROR;
      te_d[TRC_CLS_END][r].ring = RING_W'(r);
      te_d[TRC_CLS_END][r].tag = j.done_tag;
      te_d[TRC_CLS_END][r].arg = TRC_ARG_W'(j.done_status);
      // An abort and a descriptor error of one ring never fall in one cycle: they share a class.
      tv_d[TRC_CLS_ABORT][r] = j.abort_acc | j.derr;
      te_d[TRC_CLS_ABORT][r].kind = j.derr ? TRC_KIND_ERROR : TRC_KIND_ABORT;
      te_d[TRC_CLS_ABORT][r].ring = RING_W'(r);
      te_d[TRC_CLS_ABORT][r].tag = j.derr ? j.derr_tag : '0;
      te_d[TRC_CLS_ABORT][r].arg = j.derr ? TRC_ARG_W'(j.derr_status) : '0;
      tv_d[TRC_CLS_STATE][r] = (jm_regs_ring_state_i[r] != state_q[r]);
      te_d[TRC_CLS_STATE][r].kind = TRC_KIND_STATE;
      te_d[TRC_CLS_STATE][r].ring = RING_W'(r);
      te_d[TRC_CLS_STATE][r].arg = TRC_ARG_W'({1'b0, state_q[r], 1'b0, jm_regs_ring_state_i[r]});
      // Entry into (argument 1) and exit from (argument 0) the throttled state.
      tv_d[ClsThr][r] = (dbg_evt_i.throttled[r] != thr_q[r]);
      te_d[ClsThr][r].kind = TRC_KIND_THROTTLE;
      te_d[ClsThr][r].ring = RING_W'(r);
      te_d[ClsThr][r].arg = TRC_ARG_W'(dbg_evt_i.throttled[r]);
    end
    // Engine events (one source each).
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      tv_d[TRC_CLS_QR0+e][0] = qr_tile_out[e];
      te_d[TRC_CLS_QR0+e][0].kind = TRC_KIND_QR_DONE;
      te_d[TRC_CLS_QR0+e][0].ring = qr_dist_hdr_i[e].ring;
      te_d[TRC_CLS_QR0+e][0].engine = e[0];
      te_d[TRC_CLS_QR0+e][0].tag = ctx_tag_q[qr_dist_hdr_i[e].ctx];
      te_d[TRC_CLS_QR0+e][0].arg = qr_dist_hdr_i[e].vec_first;
      tv_d[ClsRep0+e][0] = rep_group_done[e];
      te_d[ClsRep0+e][0].kind = TRC_KIND_REP_DONE;
      te_d[ClsRep0+e][0].ring = rep_dist_hdr_i[e].ring;
      te_d[ClsRep0+e][0].engine = e[0];
      te_d[ClsRep0+e][0].tag = ctx_tag_q[rep_dist_hdr_i[e].ctx];
      te_d[ClsRep0+e][0].arg = rep_dist_hdr_i[e].vec_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tv_q  <= '0;
      thr_q <= '0;
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        state_q[r] <= RING_IDLE;
      end
    end else begin
      tv_q    <= tv_d;
      state_q <= jm_regs_ring_state_i;
      thr_q   <= dbg_evt_i.throttled[NUM_RINGS-1:0];
    end
  end

  // Event payloads: loaded with their valid (datapath, no reset).
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NCLS; c++) begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        if (tv_d[c][r]) begin
          te_q[c][r] <= te_d[c][r];
        end
      end
    end
  end

  // An accepted abort takes the ring to ABORTING in the next cycle, except in the one cycle in
  // which a DRAINING ring reaches STOPPED (nothing of it left in flight): the job manager still
  // reports that abort as accepted, but it has no effect. A registered ABORT event is therefore
  // kept only when the ring's state is ABORTING in the cycle after the abort.
  logic [NCLS-1:0][NUM_RINGS-1:0] tv_trc;

  always_comb begin
    tv_trc = tv_q;
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      tv_trc[TRC_CLS_ABORT][r] = tv_q[TRC_CLS_ABORT][r] &
          ~((te_q[TRC_CLS_ABORT][r].kind == TRC_KIND_ABORT) &
            (jm_regs_ring_state_i[r] != RING_ABORTING));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Register windows: 0x400 counters, 0x800 trace, 0xC00 capture (address bits 11:10).
  // ---------------------------------------------------------------------------------------------
  localparam logic [1:0] WinCnt = 2'd1;
  localparam logic [1:0] WinTrace = 2'd2;
  localparam logic [1:0] WinCap = 2'd3;

  logic [1:0] win;
  logic [1:0] win_q;
  vtm_reg_rsp_t cnt_rsp;
  vtm_reg_rsp_t trace_rsp;
  vtm_reg_rsp_t cap_rsp;

  assign win = cdc_regs_req_i.addr[APB_AW-1:APB_AW-2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
    end else if (cdc_regs_req_valid_i) begin
      win_q <= win;
    end
  end

  always_comb begin
    case (win_q)
      WinCnt:   dbg_regs_rsp_o = cnt_rsp;
      WinTrace: dbg_regs_rsp_o = trace_rsp;
      WinCap:   dbg_regs_rsp_o = cap_rsp;
      default:  dbg_regs_rsp_o = '0;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Blocks.
  // ---------------------------------------------------------------------------------------------
  logic [CNT_NUM-1:0][CNT_INC_W-1:0] cnt_inc;

  vtm_dbg_evt #(
      .NUM_QR   (NUM_QR),
      .NUM_LANES(NUM_LANES),
      .NUM_RINGS(NUM_RINGS)
  ) u_evt (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .evt_i (dbg_evt_i),
      .inc_o (cnt_inc)
  );

  vtm_dbg_cnt #(
      .NUM_QR   (NUM_QR),
      .NUM_LANES(NUM_LANES),
      .NUM_RINGS(NUM_RINGS)
  ) u_cnt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .win_valid_i(cdc_regs_req_valid_i && (win == WinCnt)),
      .req_i      (cdc_regs_req_i),
      .rsp_o      (cnt_rsp),
      .inc_i      (cnt_inc),
      .cnt_ovf_o  (dbg_regs_cnt_ovf_o)
  );

  vtm_dbg_trace #(
      .NCLS     (NCLS),
      .NUM_RINGS(NUM_RINGS),
      .DEPTH    (TRACE_DEPTH)
  ) u_trace (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .win_valid_i (cdc_regs_req_valid_i && (win == WinTrace)),
      .req_i       (cdc_regs_req_i),
      .rsp_o       (trace_rsp),
      .evt_valid_i (tv_trc),
      .evt_i       (te_q),
      .trace_full_o(dbg_regs_trace_full_o)
  );

  vtm_dbg_cap #(
      .NUM_LANES(NUM_LANES),
      .K_MAX    (K_MAX)
  ) u_cap (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .win_valid_i      (cdc_regs_req_valid_i && (win == WinCap)),
      .req_i            (cdc_regs_req_i),
      .rsp_o            (cap_rsp),
      .ctx_tag_i        (ctx_tag_q),
      .dist_lane_valid_i(dist_lane_valid),
      .dist_lane_data_i (dist_lane_data_i),
      .lane_rob_valid_i (lane_rob_valid),
      .lane_rob_ready_i (lane_rob_ready),
      .lane_rob_data_i  (lane_rob_data_i),
      .lane_cap_surv_i  (lane_cap_surv_i)
  );

endmodule
