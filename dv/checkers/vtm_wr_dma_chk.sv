// vtm_wr_dma_chk: concurrent assertions on vtm_wr_dma, bound into every instance.
// Function: handshake rules on the vector, status, AW, W and B interfaces; AXI4 rules at the write
//   ports (INCR, full-width beats, at most 16 beats, no 4 KB crossing, an AWID is not reused while
//   outstanding, B only for outstanding IDs, W beats only for a burst whose AW was accepted,
//   WLAST on the burst's last beat, WSTRB not empty); input legality (LLR bytes 1..32, status
//   address a multiple of 4); the internal W output FIFO never refuses a read-ahead beat and the
//   W buffer never overflows.
module vtm_wr_dma_chk
  import vtm_pkg::*;
#(
    parameter int unsigned AXI_DW = 128
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           rob_wr_valid_i,
    input logic                           rob_wr_ready_o,
    input vtm_wr_vec_t                    rob_wr_vec_i,
    input logic                           jm_wr_status_valid_i,
    input logic                           jm_wr_status_ready_o,
    input vtm_status_wr_t                 jm_wr_status_i,
    input logic                           wr_jm_retire_valid_o,
    input logic                           wr_jm_status_ack_valid_o,
    input logic           [AXI_WID_W-1:0] m_axi_awid_o,
    input logic           [   AXI_AW-1:0] m_axi_awaddr_o,
    input logic           [          7:0] m_axi_awlen_o,
    input logic           [          2:0] m_axi_awsize_o,
    input logic           [          1:0] m_axi_awburst_o,
    input logic           [          3:0] m_axi_awcache_o,
    input logic           [          2:0] m_axi_awprot_o,
    input logic                           m_axi_awvalid_o,
    input logic                           m_axi_awready_i,
    input logic           [   AXI_DW-1:0] m_axi_wdata_o,
    input logic           [ AXI_DW/8-1:0] m_axi_wstrb_o,
    input logic                           m_axi_wlast_o,
    input logic                           m_axi_wvalid_o,
    input logic                           m_axi_wready_i,
    input logic           [AXI_WID_W-1:0] m_axi_bid_i,
    input logic           [          1:0] m_axi_bresp_i,
    input logic                           m_axi_bvalid_i,
    input logic                           m_axi_bready_o,
    // Internal: read-ahead into the W output FIFO, and the W buffer fill
    input logic                           w_fifo_push,
    input logic                           w_fifo_in_ready,
    input logic                           wbuf_we,
    input logic                           wbuf_full
);

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned OffW = unsigned'($clog2(BeatBytes));
  // AW lengths accepted and not yet fully written, in order.
  localparam int unsigned AwQ = AXI_WR_IDS + 1;
  localparam int unsigned AwQW = unsigned'($clog2(AwQ));

  logic [AXI_WR_IDS-1:0]      id_busy_q;
  logic [       AwQ-1:0][7:0] awq_len_q;
  logic [      AwQW-1:0]      awq_wr_q;
  logic [      AwQW-1:0]      awq_rd_q;
  logic [        AwQW:0]      awq_cnt_q;
  logic [           7:0]      w_beat_q;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       b_fire;
  logic [          12:0]      aw_end;

  assign aw_fire = m_axi_awvalid_o & m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o & m_axi_wready_i;
  assign b_fire  = m_axi_bvalid_i & m_axi_bready_o;
  assign aw_end  = 13'(m_axi_awaddr_o[11:0]) + 13'((m_axi_awlen_o + 8'd1) * 8'(BeatBytes));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      awq_len_q <= '0;
      awq_wr_q  <= '0;
      awq_rd_q  <= '0;
      awq_cnt_q <= '0;
      w_beat_q  <= '0;
    end else begin
      if (b_fire) begin
        id_busy_q[m_axi_bid_i] <= 1'b0;
      end
      if (aw_fire) begin
        id_busy_q[m_axi_awid_o] <= 1'b1;
        awq_len_q[awq_wr_q]     <= m_axi_awlen_o;
        awq_wr_q                <= (awq_wr_q == AwQW'(AwQ - 1)) ? '0 : awq_wr_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= m_axi_wlast_o ? 8'd0 : w_beat_q + 8'd1;
        if (m_axi_wlast_o) begin
          awq_rd_q <= (awq_rd_q == AwQW'(AwQ - 1)) ? '0 : awq_rd_q + 1'b1;
        end
      end
      awq_cnt_q <= awq_cnt_q + (AwQW + 1)'(aw_fire) - (AwQW + 1)'(w_fire & m_axi_wlast_o);
    end
  end

  vtm_hs_chk #(
      .WIDTH($bits(vtm_wr_vec_t))
  ) u_vec_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rob_wr_valid_i),
      .ready_i(rob_wr_ready_o),
      .data_i (rob_wr_vec_i)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_status_wr_t))
  ) u_status_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(jm_wr_status_valid_i),
      .ready_i(jm_wr_status_ready_o),
      .data_i (jm_wr_status_i)
  );

  vtm_hs_chk #(
      .WIDTH(AXI_WID_W + AXI_AW + 8 + 3 + 2 + 4 + 3)
  ) u_aw_hs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(m_axi_awvalid_o),
      .ready_i(m_axi_awready_i),
      .data_i({
        m_axi_awid_o,
        m_axi_awaddr_o,
        m_axi_awlen_o,
        m_axi_awsize_o,
        m_axi_awburst_o,
        m_axi_awcache_o,
        m_axi_awprot_o
      })
  );

  vtm_hs_chk #(
      .WIDTH(AXI_DW + AXI_DW / 8 + 1)
  ) u_w_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(m_axi_wvalid_o),
      .ready_i(m_axi_wready_i),
      .data_i ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o})
  );

  vtm_hs_chk #(
      .WIDTH(AXI_WID_W + 2)
  ) u_b_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(m_axi_bvalid_i),
      .ready_i(m_axi_bready_o),
      .data_i ({m_axi_bid_i, m_axi_bresp_i})
  );

  // Input legality.
  a_vec_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rob_wr_valid_i |->
      (rob_wr_vec_i.tag.llr_bytes != '0) &&
      (rob_wr_vec_i.tag.llr_bytes <= LLR_BYTES_W'(LLR_PER_VEC_MAX)))
  else $error("%m: vector LLR byte count outside 1..LLR_PER_VEC_MAX");

  a_status_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jm_wr_status_valid_i |->
      (jm_wr_status_i.addr[1:0] == 2'b00))
  else $error("%m: status write address not a multiple of 4");

  // AXI4 write rules.
  a_aw_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |->
      (m_axi_awlen_o < 8'(AXI_BURST_MAX)) && (m_axi_awsize_o == 3'(OffW)) &&
      (m_axi_awburst_o == AXI_BURST_INCR) && (m_axi_awaddr_o[OffW-1:0] == '0))
  else $error("%m: AW burst length, size, type or alignment illegal");

  a_aw_4kb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |->
      (aw_end <= 13'(AXI_4KB)))
  else $error("%m: AW burst crosses a 4 KB boundary");

  a_aw_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> !id_busy_q[m_axi_awid_o])
  else $error("%m: AWID reused while its burst is outstanding");

  a_b_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> id_busy_q[m_axi_bid_i])
  else $error("%m: B for an ID with no outstanding burst");

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o |-> (awq_cnt_q != '0))
  else $error("%m: W beat before its burst's AW was accepted");

  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && (awq_cnt_q != '0) |->
      (m_axi_wlast_o == (w_beat_q == awq_len_q[awq_rd_q])))
  else $error("%m: WLAST not on the burst's last beat");

  a_w_strb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o |-> (m_axi_wstrb_o != '0))
  else $error("%m: W beat with no byte strobe");

  a_pulses_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {wr_jm_retire_valid_o, wr_jm_status_ack_valid_o}
  ))
  else $error("%m: retire or status acknowledge strobe is X");

  // Internals.
  a_w_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fifo_push |-> w_fifo_in_ready)
  else $error("%m: W read-ahead beat refused by the output FIFO");

  a_wbuf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbuf_we |-> !wbuf_full)
  else $error("%m: W buffer written while full");

endmodule
