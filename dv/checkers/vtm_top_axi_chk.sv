// vtm_top_axi_chk: AXI4 rules at the block's manager port, bound into vtm_top.
// Function: concurrent assertions on clk_i while rst_ni is high:
//   - AR, AW and W hold valid and payload until ready (vtm_hs_chk); RREADY and BREADY known;
//     no unknown payload while valid;
//   - AxSIZE = log2(AXI_DW/8), AxBURST = INCR, AxLEN 0 .. 15, ARADDR aligned to the beat, no
//     burst crosses a 4 KB boundary (AWADDR taken from its aligned-down beat);
//   - at most 16 reads (AR to RLAST) and 8 writes (AW to B) outstanding; an ID is not reused
//     while its burst is outstanding; R and B only for outstanding IDs (memory model);
//   - W beats only for an accepted AW (or one accepted in the same cycle), WLAST exactly on the
//     burst's last beat;
//   - WSTRB: one contiguous run of bytes, none below the AWADDR offset in the first beat, every
//     beat after the first starts at byte 0 and every beat before the last ends at the top
//     byte (LLRs are packed without gaps).
module vtm_top_axi_chk
  import vtm_pkg::*;
#(
    parameter int unsigned AXI_DW = 128
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [AXI_WID_W-1:0] m_axi_awid_o,
    input logic [   AXI_AW-1:0] m_axi_awaddr_o,
    input logic [          7:0] m_axi_awlen_o,
    input logic [          2:0] m_axi_awsize_o,
    input logic [          1:0] m_axi_awburst_o,
    input logic [          3:0] m_axi_awcache_o,
    input logic [          2:0] m_axi_awprot_o,
    input logic                 m_axi_awvalid_o,
    input logic                 m_axi_awready_i,
    input logic [   AXI_DW-1:0] m_axi_wdata_o,
    input logic [ AXI_DW/8-1:0] m_axi_wstrb_o,
    input logic                 m_axi_wlast_o,
    input logic                 m_axi_wvalid_o,
    input logic                 m_axi_wready_i,
    input logic [AXI_WID_W-1:0] m_axi_bid_i,
    input logic [          1:0] m_axi_bresp_i,
    input logic                 m_axi_bvalid_i,
    input logic                 m_axi_bready_o,
    input logic [AXI_RID_W-1:0] m_axi_arid_o,
    input logic [   AXI_AW-1:0] m_axi_araddr_o,
    input logic [          7:0] m_axi_arlen_o,
    input logic [          2:0] m_axi_arsize_o,
    input logic [          1:0] m_axi_arburst_o,
    input logic [          3:0] m_axi_arcache_o,
    input logic [          2:0] m_axi_arprot_o,
    input logic                 m_axi_arvalid_o,
    input logic                 m_axi_arready_i,
    input logic [AXI_RID_W-1:0] m_axi_rid_i,
    input logic [   AXI_DW-1:0] m_axi_rdata_i,
    input logic [          1:0] m_axi_rresp_i,
    input logic                 m_axi_rlast_i,
    input logic                 m_axi_rvalid_i,
    input logic                 m_axi_rready_o
);

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned OffW = $clog2(BeatBytes);
  localparam int unsigned AwFifoDepth = 16;
  localparam int unsigned AwPtrW = $clog2(AwFifoDepth);
  localparam int unsigned ArW = AXI_RID_W + AXI_AW + 8 + 3 + 2 + 4 + 3;
  localparam int unsigned AwW = AXI_WID_W + AXI_AW + 8 + 3 + 2 + 4 + 3;
  localparam int unsigned WW = AXI_DW + AXI_DW / 8 + 1;

  // -----------------------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------------------
  vtm_hs_chk #(
      .WIDTH(ArW)
  ) u_ar_hs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(m_axi_arvalid_o),
      .ready_i(m_axi_arready_i),
      .data_i({
        m_axi_arid_o,
        m_axi_araddr_o,
        m_axi_arlen_o,
        m_axi_arsize_o,
        m_axi_arburst_o,
        m_axi_arcache_o,
        m_axi_arprot_o
      })
  );

  vtm_hs_chk #(
      .WIDTH(AwW)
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
      .WIDTH(WW)
  ) u_w_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(m_axi_wvalid_o),
      .ready_i(m_axi_wready_i),
      .data_i ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o})
  );

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {m_axi_rready_o, m_axi_bready_o}
  ))
  else $error("%m: RREADY or BREADY unknown out of reset");

  a_ar_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |-> !$isunknown(
      {
        m_axi_arid_o,
        m_axi_araddr_o,
        m_axi_arlen_o,
        m_axi_arsize_o,
        m_axi_arburst_o,
        m_axi_arcache_o,
        m_axi_arprot_o
      }
  ))
  else $error("%m: AR payload unknown while ARVALID");

  a_aw_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |-> !$isunknown(
      {
        m_axi_awid_o,
        m_axi_awaddr_o,
        m_axi_awlen_o,
        m_axi_awsize_o,
        m_axi_awburst_o,
        m_axi_awcache_o,
        m_axi_awprot_o
      }
  ))
  else $error("%m: AW payload unknown while AWVALID");

  a_w_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o |-> !$isunknown(
      {m_axi_wstrb_o, m_axi_wlast_o}
  ))
  else $error("%m: WSTRB or WLAST unknown while WVALID");

  // -----------------------------------------------------------------------------------------
  // Burst attributes and 4 KB
  // -----------------------------------------------------------------------------------------
  logic [12:0] ar_end;
  logic [12:0] aw_end;
  assign ar_end = 13'(m_axi_araddr_o[11:0]) + 13'((m_axi_arlen_o + 8'd1) * 8'(BeatBytes));
  assign aw_end = 13'({m_axi_awaddr_o[11:OffW], OffW'(0)}) +
      13'((m_axi_awlen_o + 8'd1) * 8'(BeatBytes));

  a_ar_attr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |->
      m_axi_arsize_o == 3'(OffW) && m_axi_arburst_o == AXI_BURST_INCR &&
      m_axi_arlen_o < 8'(AXI_BURST_MAX))
  else
    $error("%m: ARSIZE %0d ARBURST %0d ARLEN %0d", m_axi_arsize_o, m_axi_arburst_o, m_axi_arlen_o);

  a_ar_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |->
      m_axi_araddr_o[OffW-1:0] == '0)
  else $error("%m: ARADDR 0x%010h not aligned to the beat", m_axi_araddr_o);

  a_ar_4kb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |-> ar_end <= 13'h1000)
  else $error("%m: read burst at 0x%010h, ARLEN %0d crosses 4 KB", m_axi_araddr_o, m_axi_arlen_o);

  a_aw_attr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |->
      m_axi_awsize_o == 3'(OffW) && m_axi_awburst_o == AXI_BURST_INCR &&
      m_axi_awlen_o < 8'(AXI_BURST_MAX))
  else
    $error("%m: AWSIZE %0d AWBURST %0d AWLEN %0d", m_axi_awsize_o, m_axi_awburst_o, m_axi_awlen_o);

  a_aw_4kb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |-> aw_end <= 13'h1000)
  else $error("%m: write burst at 0x%010h, AWLEN %0d crosses 4 KB", m_axi_awaddr_o, m_axi_awlen_o);

  // -----------------------------------------------------------------------------------------
  // Outstanding bursts and IDs
  // -----------------------------------------------------------------------------------------
  logic                  ar_fire;
  logic                  r_fire;
  logic                  rlast_fire;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic [AXI_RD_IDS-1:0] rd_busy_q;
  logic [AXI_WR_IDS-1:0] wr_busy_q;
  logic [           5:0] rd_cnt_q;
  logic [           5:0] wr_cnt_q;

  assign ar_fire = m_axi_arvalid_o & m_axi_arready_i;
  assign r_fire = m_axi_rvalid_i & m_axi_rready_o;
  assign rlast_fire = r_fire & m_axi_rlast_i;
  assign aw_fire = m_axi_awvalid_o & m_axi_awready_i;
  assign w_fire = m_axi_wvalid_o & m_axi_wready_i;
  assign b_fire = m_axi_bvalid_i & m_axi_bready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      wr_busy_q <= '0;
      rd_cnt_q  <= '0;
      wr_cnt_q  <= '0;
    end else begin
      if (rlast_fire) rd_busy_q[m_axi_rid_i] <= 1'b0;
      if (ar_fire) rd_busy_q[m_axi_arid_o] <= 1'b1;
      if (b_fire) wr_busy_q[m_axi_bid_i] <= 1'b0;
      if (aw_fire) wr_busy_q[m_axi_awid_o] <= 1'b1;
      rd_cnt_q <= rd_cnt_q + 6'(ar_fire) - 6'(rlast_fire);
      wr_cnt_q <= wr_cnt_q + 6'(aw_fire) - 6'(b_fire);
    end
  end

  a_rd_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_cnt_q <= 6'(AXI_RD_IDS))
  else $error("%m: %0d read bursts outstanding, at most %0d", rd_cnt_q, AXI_RD_IDS);

  a_wr_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_cnt_q <= 6'(AXI_WR_IDS))
  else $error("%m: %0d write bursts outstanding, at most %0d", wr_cnt_q, AXI_WR_IDS);

  a_arid_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |->
      !rd_busy_q[m_axi_arid_o] || (rlast_fire && m_axi_rid_i == m_axi_arid_o))
  else $error("%m: ARID %0d reused while its burst is outstanding", m_axi_arid_o);

  a_awid_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |->
      !wr_busy_q[m_axi_awid_o] || (b_fire && m_axi_bid_i == m_axi_awid_o))
  else $error("%m: AWID %0d reused while its burst is outstanding", m_axi_awid_o);

  a_rid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> rd_busy_q[m_axi_rid_i])
  else $error("%m: R beat for RID %0d with no burst outstanding", m_axi_rid_i);

  a_bid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> wr_busy_q[m_axi_bid_i])
  else $error("%m: B for BID %0d with no burst outstanding", m_axi_bid_i);

  // -----------------------------------------------------------------------------------------
  // W beats against the accepted AWs
  // -----------------------------------------------------------------------------------------
  logic [AwFifoDepth-1:0][     7:0] awf_len_q;
  logic [AwFifoDepth-1:0][OffW-1:0] awf_off_q;
  logic [     AwPtrW-1:0]           awf_rd_q;
  logic [     AwPtrW-1:0]           awf_wr_q;
  logic [       AwPtrW:0]           awf_cnt_q;
  logic [            7:0]           w_beat_q;
  logic                             w_have_aw;
  logic [            7:0]           w_len;
  logic [       OffW-1:0]           w_off;
  logic                             w_first;
  logic                             w_last_exp;
  logic [   AXI_DW/8-1:0]           strb_low;
  logic [   AXI_DW/8-1:0]           strb_below;
  logic                             strb_contig;

  // The burst W beats belong to: the oldest AW without its W, or the AW of this cycle.
  assign w_have_aw = (awf_cnt_q != '0) || aw_fire;
  assign w_len = (awf_cnt_q != '0) ? awf_len_q[awf_rd_q] : m_axi_awlen_o;
  assign w_off = (awf_cnt_q != '0) ? awf_off_q[awf_rd_q] : m_axi_awaddr_o[OffW-1:0];
  assign w_first = (w_beat_q == 8'd0);
  assign w_last_exp = (w_beat_q == w_len);
  assign strb_below = ((AXI_DW / 8)'(1) << w_off) - (AXI_DW / 8)'(1);

  // WSTRB shifted down to its lowest set bit; contiguous when that plus one is a power of two.
  always_comb begin
    strb_low = m_axi_wstrb_o;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      if (!strb_low[0] && strb_low != '0) strb_low = strb_low >> 1;
    end
    strb_contig = ((strb_low & (strb_low + 1'b1)) == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awf_rd_q  <= '0;
      awf_wr_q  <= '0;
      awf_cnt_q <= '0;
      w_beat_q  <= '0;
    end else begin
      if (aw_fire) awf_wr_q <= awf_wr_q + 1'b1;
      if (w_fire && m_axi_wlast_o && w_have_aw) awf_rd_q <= awf_rd_q + 1'b1;
      awf_cnt_q <= awf_cnt_q + (AwPtrW + 1)'(aw_fire) -
          (AwPtrW + 1)'(w_fire && m_axi_wlast_o && w_have_aw);
      if (w_fire) w_beat_q <= m_axi_wlast_o ? 8'd0 : w_beat_q + 8'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      awf_len_q[awf_wr_q] <= m_axi_awlen_o;
      awf_off_q[awf_wr_q] <= m_axi_awaddr_o[OffW-1:0];
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> w_have_aw)
  else $error("%m: W beat before its AW");

  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && w_have_aw |->
      m_axi_wlast_o == w_last_exp)
  else
    $error(
        "%m: WLAST %0d on beat %0d of a burst of %0d beats", m_axi_wlast_o, w_beat_q, w_len + 8'd1
    );

  a_aw_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awf_cnt_q <= (AwPtrW + 1)'(AwFifoDepth))
  else $error("%m: more than %0d AWs ahead of their W data", AwFifoDepth);

  a_wstrb_contig :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |->
      m_axi_wstrb_o != '0 && strb_contig)
  else $error("%m: WSTRB 0x%0h is not one contiguous run of bytes", m_axi_wstrb_o);

  a_wstrb_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && w_have_aw && w_first |->
      (m_axi_wstrb_o & strb_below) == '0)
  else
    $error("%m: WSTRB 0x%0h below the AWADDR offset %0d in the first beat", m_axi_wstrb_o, w_off);

  a_wstrb_dense_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && !w_first |-> m_axi_wstrb_o[0])
  else $error("%m: WSTRB 0x%0h of a beat after the first does not start at byte 0", m_axi_wstrb_o);

  a_wstrb_dense_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire && !m_axi_wlast_o |->
      m_axi_wstrb_o[BeatBytes-1])
  else
    $error("%m: WSTRB 0x%0h of a beat before the last does not end at the top byte", m_axi_wstrb_o);

  // Read and write data are checked by the testbench's scoreboard.
  logic unused_ok;
  assign unused_ok = ^{m_axi_wdata_o, m_axi_rdata_i, m_axi_rresp_i, m_axi_bresp_i};

endmodule
