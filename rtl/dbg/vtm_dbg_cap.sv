// vtm_dbg_cap: capture of one chosen vector and its register window (0xC00 - 0xFFF).
// Function: armed by CAP_CTRL.ARM with (CAP_RING, CAP_TAG, CAP_VEC). The first vector sent by
//   the distributor whose tag has the capture flag (descriptor flag 2), the ring, the job tag
//   (looked up by context in ctx_tag_i) and the vector index freezes its R, z, sizes, sequence
//   number and lane (ARMED to PENDING). When that lane delivers the vector with the same
//   sequence number, its LLRs, counters, killed flag and final survivor list are frozen
//   (PENDING to DONE). A CAP_CTRL write in the cycle of a match wins over the match.
// Latency: the captured values are registered in the cycle after the transfer; register answers
//   are registered, one cycle after the request.
// Handshakes: observes the distributor's credit-based valid and the lanes' valid/ready; drives
//   nothing back. win_valid_i request answered by rsp_o in the next cycle.
module vtm_dbg_cap
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_llr_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned K_MAX     = 16
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Register request of the capture window, answered in the next cycle
    input  logic                                         win_valid_i,
    input  vtm_reg_req_t                                 req_i,
    output vtm_reg_rsp_t                                 rsp_o,
    // Job tag of each job context (bits 15:0 of the descriptor's tag)
    input  logic          [CTX_LIMIT-1:0][TRC_TAG_W-1:0] ctx_tag_i,
    // Distributor to lanes
    input  logic          [NUM_LANES-1:0]                dist_lane_valid_i,
    input  vtm_lane_in_t                                 dist_lane_data_i,
    // Lanes to the output reorder, survivor lists beside them
    input  logic          [NUM_LANES-1:0]                lane_rob_valid_i,
    input  logic          [NUM_LANES-1:0]                lane_rob_ready_i,
    input  vtm_lane_out_t [NUM_LANES-1:0]                lane_rob_data_i,
    input  vtm_llr_surv_t [NUM_LANES-1:0]                lane_cap_surv_i
);

  if (NUM_LANES < 1 || NUM_LANES > LANES_LIMIT) begin : gen_lanes_check
    $error("vtm_dbg_cap: NUM_LANES must be 1..LANES_LIMIT");
  end
  if (K_MAX < 1 || K_MAX > K_LIMIT) begin : gen_k_check
    $error("vtm_dbg_cap: K_MAX must be 1..K_LIMIT");
  end

  localparam int LaneIdxW = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;

  // ---------------------------------------------------------------------------------------------
  // Control registers.
  // ---------------------------------------------------------------------------------------------
  logic                          req_wr;
  logic          [   APB_DW-1:0] wmask;
  logic          [   APB_DW-1:0] w1;
  logic                          ctrl_wr;
  logic                          arm;
  logic                          disarm;
  logic          [   RING_W-1:0] ring_q;
  logic          [TRC_TAG_W-1:0] tag_q;
  logic          [ VCOUNT_W-1:0] vec_q;
  logic                          armed_q;
  logic                          pending_q;
  logic                          done_q;
  logic                          killed_q;
  logic          [ LaneIdxW-1:0] lane_q;
  logic                          in_match;
  logic          [ LaneIdxW-1:0] in_lane;
  logic                          out_match;
  vtm_lane_out_t                 out_sel;
  // Captured data.
  vtm_rmat_t                     r_q;
  vtm_zvec_t                     z_q;
  logic          [     NT_W-1:0] nt_q;
  logic          [     NR_W-1:0] nr_q;
  vtm_mod_e                      modu_q;
  logic          [      K_W-1:0] k_q;
  logic          [    SEQ_W-1:0] dist_seq_q;
  vtm_llr_vec_t                  llr_q;
  logic          [ DP_CNT_W-1:0] dp_used_q;
  logic          [ DP_CNT_W-1:0] relaxed_q;
  vtm_llr_surv_t                 surv_q;

  assign req_wr  = win_valid_i & req_i.write;
  assign wmask   = vtm_strb_mask(req_i.strb);
  assign w1      = req_i.wdata & wmask;
  assign ctrl_wr = req_wr && (req_i.addr == REG_CAP_CTRL);
  assign arm     = ctrl_wr & w1[CAP_CTRL_ARM_BIT] & ~w1[CAP_CTRL_DISARM_BIT];
  assign disarm  = ctrl_wr & w1[CAP_CTRL_DISARM_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q <= '0;
      tag_q  <= '0;
      vec_q  <= '0;
    end else begin
      if (req_wr && (req_i.addr == REG_CAP_RING)) begin
        ring_q <= RING_W'(w1 | (32'(ring_q) & ~wmask));
      end
      if (req_wr && (req_i.addr == REG_CAP_TAG)) begin
        tag_q <= TRC_TAG_W'(w1 | (32'(tag_q) & ~wmask));
      end
      if (req_wr && (req_i.addr == REG_CAP_VEC)) begin
        vec_q <= VCOUNT_W'(w1 | (32'(vec_q) & ~wmask));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Matches.
  // ---------------------------------------------------------------------------------------------
  // Only the ring, context, vector index and capture flag of the tag are compared.
  // verilator lint_off UNUSEDSIGNAL
  vtm_vec_tag_t in_tag;
  // verilator lint_on UNUSEDSIGNAL
  assign in_tag = dist_lane_data_i.tag;

  always_comb begin
    in_match = armed_q && (dist_lane_valid_i != '0) && in_tag.capture && (in_tag.ring == ring_q) &&
        (in_tag.vec_index == vec_q) && (ctx_tag_i[in_tag.ctx] == tag_q) && !(arm | disarm);
    in_lane = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (dist_lane_valid_i[l]) begin
        in_lane = LaneIdxW'(l);
      end
    end
  end

  always_comb begin
    out_sel = lane_rob_data_i[lane_q];
    out_match = pending_q && lane_rob_valid_i[lane_q] && lane_rob_ready_i[lane_q] &&
        (out_sel.tag.seq == dist_seq_q) && !(arm | disarm);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      pending_q <= 1'b0;
      done_q    <= 1'b0;
      killed_q  <= 1'b0;
      lane_q    <= '0;
    end else begin
      if (arm) begin
        armed_q   <= 1'b1;
        pending_q <= 1'b0;
        done_q    <= 1'b0;
        killed_q  <= 1'b0;
        lane_q    <= '0;
      end else if (disarm) begin
        armed_q   <= 1'b0;
        pending_q <= 1'b0;
      end else if (in_match) begin
        armed_q   <= 1'b0;
        pending_q <= 1'b1;
        lane_q    <= in_lane;
      end else if (out_match) begin
        pending_q <= 1'b0;
        done_q    <= 1'b1;
        killed_q  <= out_sel.tag.killed;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Captured data (enables; the registers the register map resets have a reset).
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (in_match) begin
      for (int unsigned i = 0; i < NT_MAX; i++) begin
        for (int unsigned j = 0; j < NT_MAX; j++) begin
          r_q[i][j] <= (j < i) ? '0 : dist_lane_data_i.r[i][j];
        end
      end
      z_q <= dist_lane_data_i.z;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_match) begin
      llr_q  <= out_sel.llr;
      surv_q <= lane_cap_surv_i[lane_q];
    end
  end

  // CAP_PARAMS, CAP_COUNTS and CAP_SEQ read 0 after reset (the register map's reset column);
  // R, z, the LLRs and the survivors are undefined until captured and have no reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nt_q       <= '0;
      nr_q       <= '0;
      modu_q     <= MOD_QPSK;
      k_q        <= '0;
      dist_seq_q <= '0;
    end else if (in_match) begin
      nt_q       <= dist_lane_data_i.params.nt;
      nr_q       <= dist_lane_data_i.params.nr;
      modu_q     <= dist_lane_data_i.params.modu;
      k_q        <= dist_lane_data_i.params.k;
      dist_seq_q <= dist_lane_data_i.tag.seq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_used_q <= '0;
      relaxed_q <= '0;
    end else if (out_match) begin
      dp_used_q <= out_sel.dp_used;
      relaxed_q <= out_sel.relaxed_fills;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data, registered. Offsets relative to the window: 0x000 - 0x01C control and status,
  // 0x040 R, 0x080 z, 0x0C0 LLRs, 0x100 - 0x1FC survivors (16 bytes each).
  // ---------------------------------------------------------------------------------------------
  vtm_reg_rsp_t rsp_d;
  vtm_reg_rsp_t rsp_q;

  // A real symbol, sign-extended to a byte (cast through unsigned bits).
  function automatic logic [7:0] sym_byte(vtm_sym_t s);
    logic [SYM_W-1:0] u;
    u = unsigned'(s);
    return {{(8 - SYM_W) {u[SYM_W-1]}}, u};
  endfunction

  always_comb begin
    logic      [ 9:0] off;
    logic      [31:0] d;
    logic             hit;
    logic             ro;
    logic      [ 3:0] w4;
    logic      [ 3:0] e;
    logic      [ 1:0] h;
    vtm_path_t        p;
    off   = 10'(req_i.addr - REG_CAP_BASE);
    w4    = off[5:2];
    e     = off[7:4];
    h     = off[3:2];
    p     = surv_q[e];
    d     = '0;
    hit   = 1'b0;
    ro    = 1'b1;
    rsp_d = '0;
    if (off[1:0] == 2'b00) begin
      case (off[9:6])
        4'd0: begin
          hit = (w4 <= 4'd7);
          case (w4)
            4'd0:    ro = 1'b0;
            4'd1: begin
              d[CAP_STATUS_ARMED_BIT]          = armed_q;
              d[CAP_STATUS_PENDING_BIT]        = pending_q;
              d[CAP_STATUS_DONE_BIT]           = done_q;
              d[CAP_STATUS_KILLED_BIT]         = killed_q;
              d[CAP_STATUS_LANE_LSB+:LaneIdxW] = lane_q;
            end
            4'd2: begin
              d  = 32'(ring_q);
              ro = 1'b0;
            end
            4'd3: begin
              d  = 32'(tag_q);
              ro = 1'b0;
            end
            4'd4: begin
              d  = 32'(vec_q);
              ro = 1'b0;
            end
            4'd5: begin
              d[0+:NT_W] = nt_q;
              d[4+:NR_W] = nr_q;
              d[9:8] = modu_q;
              d[16+:K_W] = k_q;
            end
            4'd6: begin
              d[0+:DP_CNT_W] = dp_used_q;
              d[8+:DP_CNT_W] = relaxed_q;
            end
            4'd7:    d = 32'(dist_seq_q);
            default: d = '0;
          endcase
        end
        4'd1: begin
          hit = 1'b1;
          d   = r_q[w4[3:2]][w4[1:0]];
        end
        4'd2: begin
          hit = (w4 < 4'(NT_MAX));
          d   = z_q[w4[1:0]];
        end
        4'd3: begin
          hit = (w4 < 4'(CAP_LLR_WORDS));
          d   = 32'(llr_q[4*w4[2:0]+:4]);
        end
        4'd4, 4'd5, 4'd6, 4'd7: begin
          hit = (32'(e) < K_MAX) && (h != 2'd3);
          case (h)
            2'd0: d = 32'(p.ped);
            2'd1:
            d = {
              sym_byte(p.sym[1].im),
              sym_byte(p.sym[1].re),
              sym_byte(p.sym[0].im),
              sym_byte(p.sym[0].re)
            };
            default:
            d = {
              sym_byte(p.sym[3].im),
              sym_byte(p.sym[3].re),
              sym_byte(p.sym[2].im),
              sym_byte(p.sym[2].re)
            };
          endcase
        end
        default: hit = 1'b0;
      endcase
    end
    if (!hit) begin
      rsp_d.slverr = 1'b1;
    end else begin
      rsp_d.slverr = req_i.write & ro;
      rsp_d.rdata  = req_i.write ? '0 : d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_i) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_o = rsp_q;

endmodule
