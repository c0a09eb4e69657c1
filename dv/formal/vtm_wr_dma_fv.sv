// vtm_wr_dma_fv: formal properties of vtm_wr_dma's response counting, bound into the unit for
// SymbiYosys (vtm_wr_dma.sby). Each property is one expression.
// Environment (assumptions): vectors and status requests hold valid and data until ready, with
// legal LLR byte counts (1 .. LLR_PER_VEC_MAX); the interconnect answers a burst only after its
// AW and its last W beat, once, with its own ID, and takes AW and W when it likes. A free
// constant byte address A and context C pick the tracked vector: the one vector of context C
// whose last LLR byte is at A; no other vector and no status word covers A, and no vector of C
// is killed (so every retire of C counts written vectors).
// Properties: W beats never precede their AW and WLAST marks beat AWLEN of the burst; a B is
// never left without an outstanding burst of its ID (checked on the environment model); the
// write DMA retires the tracked vector (the retired vectors of C pass its place in C's order)
// only after the burst whose W beat carried byte A with its strobe set has had its B: a job
// completes only after the B of its last LLR byte.
// Latency: none (checker). Handshakes: observes the rob_wr, status, AW, W and B handshakes.
module vtm_wr_dma_fv
  import vtm_pkg::*;
#(
    parameter int unsigned AXI_DW = 128,
    localparam int unsigned BeatBytes = AXI_DW / 8,
    localparam int unsigned OffW = $clog2(BeatBytes)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input vtm_ctx_mask_t                  kill_mask_i,
    input logic                           rob_wr_valid_i,
    input logic                           rob_wr_ready_o,
    input vtm_wr_vec_t                    rob_wr_vec_i,
    input logic                           jm_wr_status_valid_i,
    input logic                           jm_wr_status_ready_o,
    input vtm_status_wr_t                 jm_wr_status_i,
    input logic                           wr_jm_retire_valid_o,
    input vtm_retire_t                    wr_jm_retire_o,
    input logic           [AXI_WID_W-1:0] m_axi_awid_o,
    input logic           [   AXI_AW-1:0] m_axi_awaddr_o,
    input logic           [          7:0] m_axi_awlen_o,
    input logic                           m_axi_awvalid_o,
    input logic                           m_axi_awready_i,
    input logic           [ AXI_DW/8-1:0] m_axi_wstrb_o,
    input logic                           m_axi_wlast_o,
    input logic                           m_axi_wvalid_o,
    input logic                           m_axi_wready_i,
    input logic           [AXI_WID_W-1:0] m_axi_bid_i,
    input logic                           m_axi_bvalid_i,
    input logic                           m_axi_bready_o
);

  localparam int unsigned Ids = AXI_WR_IDS;
  localparam int unsigned QW = $clog2(Ids + 1);
  localparam int unsigned CntW = 12;

  logic                             init_q = 1'b1;
  logic                             past_ok_q = 1'b0;
  // The tracked address and context: registers that hold their value, with no reset and no
  // initial value, so that the solver picks them once (read_slang does not take anyconst).
  logic [AXI_AW-1:0]                trk_addr;
  logic [ CTX_W-1:0]                trk_ctx;
  logic                             vec_take;
  logic                             vec_of_c;
  logic                             vec_covers;
  logic                             vec_is_trk;
  logic [  AXI_AW:0]                vec_end;  // one past the vector's last byte
  logic                             aw_take;
  logic                             w_take;
  logic                             b_take;
  // Environment model of the AXI side: AW order queue (ID, AWLEN) and per-ID state.
  logic [   Ids-1:0][AXI_WID_W-1:0] awq_id_q;
  logic [   Ids-1:0][          7:0] awq_len_q;
  logic [   Ids-1:0][   AXI_AW-1:0] awq_addr_q;
  logic [    QW-1:0]                awq_n_q;  // AWs whose W beats are not all sent
  logic [       7:0]                w_beat_q;  // beats sent of the head burst
  logic [   Ids-1:0]                id_aw_q;  // ID has an accepted AW, not yet answered
  logic [   Ids-1:0]                id_wdone_q;  // its last W beat has been sent
  logic [   Ids-1:0]                id_holds_a_q;  // its W carried byte A
  // The tracked vector.
  logic                             trk_seen_q;  // accepted
  logic [  CntW-1:0]                c_acc_q;  // vectors of C accepted
  logic [  CntW-1:0]                trk_idx_q;  // its place among them
  logic [  CntW-1:0]                c_ret_q;  // vectors of C retired
  logic                             a_answered_q;  // the burst that carried A has had its B
  logic [AXI_AW-1:0]                w_addr;
  logic                             w_has_a;

  assign vec_take = rob_wr_valid_i & rob_wr_ready_o;
  assign vec_of_c = rob_wr_vec_i.tag.ctx == trk_ctx;
  assign vec_end = {1'b0, rob_wr_vec_i.tag.llr_addr} + (AXI_AW + 1)'(rob_wr_vec_i.tag.llr_bytes);
  assign vec_covers = ({1'b0, trk_addr} >= {1'b0, rob_wr_vec_i.tag.llr_addr})
                      && ({1'b0, trk_addr} < vec_end);
  assign vec_is_trk = vec_of_c && vec_end == {1'b0, trk_addr} + 1'b1;
  assign aw_take = m_axi_awvalid_o & m_axi_awready_i;
  assign w_take = m_axi_wvalid_o & m_axi_wready_i;
  assign b_take = m_axi_bvalid_i & m_axi_bready_o;
  assign w_addr = awq_addr_q[0] + (AXI_AW'(w_beat_q) << OffW);
  assign w_has_a    = (w_addr[AXI_AW-1:OffW] == trk_addr[AXI_AW-1:OffW])
                      && m_axi_wstrb_o[trk_addr[OffW-1:0]];

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    past_ok_q <= rst_ni;
    trk_addr  <= trk_addr;
    trk_ctx   <= trk_ctx;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Environment.
  always_ff @(posedge clk_i) begin
    if (rst_ni && past_ok_q && $past(rob_wr_valid_i && !rob_wr_ready_o)) begin
      assume (rob_wr_valid_i && rob_wr_vec_i == $past(rob_wr_vec_i));
    end
    if (rst_ni && past_ok_q && $past(jm_wr_status_valid_i && !jm_wr_status_ready_o)) begin
      assume (jm_wr_status_valid_i && jm_wr_status_i == $past(jm_wr_status_i));
    end
    if (rst_ni && past_ok_q && $past(m_axi_bvalid_i && !m_axi_bready_o)) begin
      assume (m_axi_bvalid_i && m_axi_bid_i == $past(m_axi_bid_i));
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (rob_wr_valid_i) begin
        assume (rob_wr_vec_i.tag.llr_bytes != '0);
        assume (32'(rob_wr_vec_i.tag.llr_bytes) <= LLR_PER_VEC_MAX);
        assume (!vec_covers || vec_is_trk);
        assume (!(vec_is_trk && trk_seen_q));
        assume (!vec_of_c || !rob_wr_vec_i.tag.killed);
      end
      if (jm_wr_status_valid_i) begin
        assume (jm_wr_status_i.addr[AXI_AW-1:2] != trk_addr[AXI_AW-1:2]);
      end
      assume (!kill_mask_i[trk_ctx]);
      if (m_axi_bvalid_i) begin
        assume (id_aw_q[m_axi_bid_i] && id_wdone_q[m_axi_bid_i]);
      end
    end
  end

  // AW order queue and per-ID state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awq_n_q      <= '0;
      w_beat_q     <= '0;
      id_aw_q      <= '0;
      id_wdone_q   <= '0;
      id_holds_a_q <= '0;
    end else begin
      if (w_take && m_axi_wlast_o) begin
        for (int unsigned i = 0; i + 1 < Ids; i++) begin
          awq_id_q[i]   <= awq_id_q[i+1];
          awq_len_q[i]  <= awq_len_q[i+1];
          awq_addr_q[i] <= awq_addr_q[i+1];
        end
        w_beat_q <= '0;
      end else if (w_take) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      if (aw_take) begin
        awq_id_q[QW'(awq_n_q-QW'(w_take&&m_axi_wlast_o))]   <= m_axi_awid_o;
        awq_len_q[QW'(awq_n_q-QW'(w_take&&m_axi_wlast_o))]  <= m_axi_awlen_o;
        awq_addr_q[QW'(awq_n_q-QW'(w_take&&m_axi_wlast_o))] <= m_axi_awaddr_o;
      end
      awq_n_q <= awq_n_q + QW'(aw_take) - QW'(w_take && m_axi_wlast_o);
      for (int unsigned i = 0; i < Ids; i++) begin
        if (b_take && m_axi_bid_i == AXI_WID_W'(i)) begin
          id_aw_q[i]      <= 1'b0;
          id_wdone_q[i]   <= 1'b0;
          id_holds_a_q[i] <= 1'b0;
        end else begin
          if (aw_take && m_axi_awid_o == AXI_WID_W'(i)) begin
            id_aw_q[i] <= 1'b1;
          end
          if (w_take && m_axi_wlast_o && awq_id_q[0] == AXI_WID_W'(i)) begin
            id_wdone_q[i] <= 1'b1;
          end
          if (w_take && w_has_a && awq_id_q[0] == AXI_WID_W'(i)) begin
            id_holds_a_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // The tracked vector's place, the retires of C, and the B of the burst that carried A.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_seen_q   <= 1'b0;
      c_acc_q      <= '0;
      trk_idx_q    <= '0;
      c_ret_q      <= '0;
      a_answered_q <= 1'b0;
    end else begin
      if (vec_take && vec_of_c) begin
        c_acc_q <= c_acc_q + 1'b1;
      end
      if (vec_take && vec_is_trk) begin
        trk_seen_q <= 1'b1;
        trk_idx_q  <= c_acc_q;
      end
      if (wr_jm_retire_valid_o && wr_jm_retire_o.ctx == trk_ctx) begin
        c_ret_q <= c_ret_q + CntW'(wr_jm_retire_o.nvec);
      end
      if (b_take && id_holds_a_q[m_axi_bid_i]) begin
        a_answered_q <= 1'b1;
      end
    end
  end

  p_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !m_axi_wvalid_o || awq_n_q != '0);
  p_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !m_axi_wvalid_o || awq_n_q == '0 || m_axi_wlast_o == (w_beat_q == awq_len_q[0]));
  p_aw_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !aw_take || !id_aw_q[m_axi_awid_o]);
  p_retire_after_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(trk_seen_q && c_ret_q > trk_idx_q) || a_answered_q);

  c_tracked_retired :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trk_seen_q && c_ret_q > trk_idx_q);

endmodule

bind vtm_wr_dma vtm_wr_dma_fv #(
    .AXI_DW(AXI_DW)
) u_vtm_wr_dma_fv (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .kill_mask_i         (kill_mask_i),
    .rob_wr_valid_i      (rob_wr_valid_i),
    .rob_wr_ready_o      (rob_wr_ready_o),
    .rob_wr_vec_i        (rob_wr_vec_i),
    .jm_wr_status_valid_i(jm_wr_status_valid_i),
    .jm_wr_status_ready_o(jm_wr_status_ready_o),
    .jm_wr_status_i      (jm_wr_status_i),
    .wr_jm_retire_valid_o(wr_jm_retire_valid_o),
    .wr_jm_retire_o      (wr_jm_retire_o),
    .m_axi_awid_o        (m_axi_awid_o),
    .m_axi_awaddr_o      (m_axi_awaddr_o),
    .m_axi_awlen_o       (m_axi_awlen_o),
    .m_axi_awvalid_o     (m_axi_awvalid_o),
    .m_axi_awready_i     (m_axi_awready_i),
    .m_axi_wstrb_o       (m_axi_wstrb_o),
    .m_axi_wlast_o       (m_axi_wlast_o),
    .m_axi_wvalid_o      (m_axi_wvalid_o),
    .m_axi_wready_i      (m_axi_wready_i),
    .m_axi_bid_i         (m_axi_bid_i),
    .m_axi_bvalid_i      (m_axi_bvalid_i),
    .m_axi_bready_o      (m_axi_bready_o)
);
