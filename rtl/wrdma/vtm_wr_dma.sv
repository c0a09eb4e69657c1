// vtm_wr_dma: write DMA of the block (LLR vectors and descriptor status words).
// Function: takes vectors in sequence order from the output reorder and packs the LLR bytes of
//   consecutive vectors of one context with contiguous addresses densely into full-width beats
//   (byte rotator by the address low bits, WSTRB on partial beats) and INCR bursts of at most 16
//   beats that never cross 4 KB. A burst closes at 16 beats or the page end, when the next
//   vector is not contiguous, after a job's last vector, or when no vector arrives for IDLE_CLOSE
//   cycles. Up to AXI_WR_IDS bursts are outstanding, one AWID each; W beats follow AW order and
//   never precede their AW. Each burst counts the vectors whose last byte it holds; bursts retire
//   in issue order on their B as vtm_retire_t {ctx, nvec, err}. Killed vectors (tag.killed or
//   the kill mask) retire at once without a write. Status write-back requests become their own
//   one-beat bursts and are answered by vtm_status_ack_t on their B.
// IDLE_CLOSE = 16: a job's last vector closes its burst at once (the single-vector job does not
//   wait), so the idle close only ends bursts of a stream that stopped (an aborted job whose
//   later vectors will never come). 16 cycles is above the normal gap between vectors of one
//   job at the target rate (about 10 cycles at four lanes of one vector per 10 cycles), so
//   steady-state bursts stay full.
// Latency: vector in to first WVALID about 8 cycles after its burst closes; B to retire 1 cycle.
// Handshakes: rob_wr, jm_wr_status, AXI AW/W/B valid/ready; retire and status ack are pulses.
module vtm_wr_dma
  import vtm_pkg::*;
  import vtm_wr_pkg::*;
#(
    parameter int unsigned AXI_DW = 128
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // AXI attributes from the register file
    input  logic            [          3:0] regs_wr_awcache_i,
    input  logic            [          2:0] regs_wr_awprot_i,
    // Kill mask from the job manager
    input  vtm_ctx_mask_t                   kill_mask_i,
    // Vectors from the output reorder, in sequence order
    input  logic                            rob_wr_valid_i,
    output logic                            rob_wr_ready_o,
    input  vtm_wr_vec_t                     rob_wr_vec_i,
    // Status write-back requests from the job manager
    input  logic                            jm_wr_status_valid_i,
    output logic                            jm_wr_status_ready_o,
    input  vtm_status_wr_t                  jm_wr_status_i,
    // Retire and status acknowledge to the job manager, single-cycle pulses
    output logic                            wr_jm_retire_valid_o,
    output vtm_retire_t                     wr_jm_retire_o,
    output logic                            wr_jm_status_ack_valid_o,
    output vtm_status_ack_t                 wr_jm_status_ack_o,
    // AXI4 write address channel
    output logic            [AXI_WID_W-1:0] m_axi_awid_o,
    output logic            [   AXI_AW-1:0] m_axi_awaddr_o,
    output logic            [          7:0] m_axi_awlen_o,
    output logic            [          2:0] m_axi_awsize_o,
    output logic            [          1:0] m_axi_awburst_o,
    output logic            [          3:0] m_axi_awcache_o,
    output logic            [          2:0] m_axi_awprot_o,
    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    // AXI4 write data channel
    output logic            [   AXI_DW-1:0] m_axi_wdata_o,
    output logic            [ AXI_DW/8-1:0] m_axi_wstrb_o,
    output logic                            m_axi_wlast_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    // AXI4 write response channel
    input  logic            [AXI_WID_W-1:0] m_axi_bid_i,
    input  logic            [          1:0] m_axi_bresp_i,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o
);

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned SpanBytes = ((BeatBytes - 1 + LLR_PER_VEC_MAX + BeatBytes - 1) /
      BeatBytes) * BeatBytes;
  // W buffer: one burst draining while the next one is packed.
  localparam int unsigned WbufDepth = 2 * AXI_BURST_MAX;
  localparam int unsigned WbufAw = unsigned'($clog2(WbufDepth));
  localparam int unsigned WbufW = AXI_DW + BeatBytes;
  localparam int unsigned IdleClose = 16;

  if ((AXI_DW != 64) && (AXI_DW != 128)) begin : gen_dw_check
    $error("vtm_wr_dma: AXI_DW must be 64 or 128");
  end

  logic                            align_pack_valid;
  logic                            align_pack_ready;
  vtm_wr_item_t                    align_pack_item;
  logic          [8*SpanBytes-1:0] align_pack_data;
  logic          [  SpanBytes-1:0] align_pack_mask;
  logic                            align_tab_kill_valid;
  logic                            tab_align_kill_ready;
  logic          [      CTX_W-1:0] align_tab_kill_ctx;
  logic                            pack_wbuf_we;
  logic          [     WbufAw-1:0] pack_wbuf_addr;
  logic          [      WbufW-1:0] pack_wbuf_data;
  logic                            tab_wbuf_re;
  logic          [     WbufAw-1:0] tab_wbuf_addr;
  logic          [      WbufW-1:0] wbuf_tab_data;
  logic                            tab_pack_wbuf_pop;
  logic                            pack_tab_close;
  vtm_wr_burst_t                   pack_tab_burst;
  logic                            tab_pack_full;

  vtm_wr_align #(
      .AXI_DW(AXI_DW)
  ) u_align (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .rob_wr_valid_i        (rob_wr_valid_i),
      .rob_wr_ready_o        (rob_wr_ready_o),
      .rob_wr_vec_i          (rob_wr_vec_i),
      .jm_wr_status_valid_i  (jm_wr_status_valid_i),
      .jm_wr_status_ready_o  (jm_wr_status_ready_o),
      .jm_wr_status_i        (jm_wr_status_i),
      .kill_mask_i           (kill_mask_i),
      .align_tab_kill_valid_o(align_tab_kill_valid),
      .tab_align_kill_ready_i(tab_align_kill_ready),
      .align_tab_kill_ctx_o  (align_tab_kill_ctx),
      .align_pack_valid_o    (align_pack_valid),
      .align_pack_ready_i    (align_pack_ready),
      .align_pack_item_o     (align_pack_item),
      .align_pack_data_o     (align_pack_data),
      .align_pack_mask_o     (align_pack_mask)
  );

  vtm_wr_pack #(
      .AXI_DW    (AXI_DW),
      .WBUF_DEPTH(WbufDepth),
      .IDLE_CLOSE(IdleClose)
  ) u_pack (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .align_pack_valid_i (align_pack_valid),
      .align_pack_ready_o (align_pack_ready),
      .align_pack_item_i  (align_pack_item),
      .align_pack_data_i  (align_pack_data),
      .align_pack_mask_i  (align_pack_mask),
      .pack_wbuf_we_o     (pack_wbuf_we),
      .pack_wbuf_addr_o   (pack_wbuf_addr),
      .pack_wbuf_data_o   (pack_wbuf_data),
      .tab_pack_wbuf_pop_i(tab_pack_wbuf_pop),
      .pack_tab_close_o   (pack_tab_close),
      .pack_tab_burst_o   (pack_tab_burst),
      .tab_pack_full_i    (tab_pack_full)
  );

  // W buffer: beats of closed and open bursts, in bus order.
  vtm_ram_1r1w #(
      .WIDTH(WbufW),
      .DEPTH(WbufDepth)
  ) u_wbuf (
      .clk_i  (clk_i),
      .we_i   (pack_wbuf_we),
      .waddr_i(pack_wbuf_addr),
      .wdata_i(pack_wbuf_data),
      .re_i   (tab_wbuf_re),
      .raddr_i(tab_wbuf_addr),
      .rdata_o(wbuf_tab_data)
  );

  vtm_wr_burst_tab #(
      .AXI_DW    (AXI_DW),
      .WBUF_DEPTH(WbufDepth)
  ) u_tab (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .regs_wr_awcache_i       (regs_wr_awcache_i),
      .regs_wr_awprot_i        (regs_wr_awprot_i),
      .pack_tab_close_i        (pack_tab_close),
      .pack_tab_burst_i        (pack_tab_burst),
      .tab_pack_full_o         (tab_pack_full),
      .tab_wbuf_re_o           (tab_wbuf_re),
      .tab_wbuf_addr_o         (tab_wbuf_addr),
      .wbuf_tab_data_i         (wbuf_tab_data),
      .tab_pack_wbuf_pop_o     (tab_pack_wbuf_pop),
      .align_tab_kill_valid_i  (align_tab_kill_valid),
      .tab_align_kill_ready_o  (tab_align_kill_ready),
      .align_tab_kill_ctx_i    (align_tab_kill_ctx),
      .wr_jm_retire_valid_o    (wr_jm_retire_valid_o),
      .wr_jm_retire_o          (wr_jm_retire_o),
      .wr_jm_status_ack_valid_o(wr_jm_status_ack_valid_o),
      .wr_jm_status_ack_o      (wr_jm_status_ack_o),
      .m_axi_awid_o            (m_axi_awid_o),
      .m_axi_awaddr_o          (m_axi_awaddr_o),
      .m_axi_awlen_o           (m_axi_awlen_o),
      .m_axi_awsize_o          (m_axi_awsize_o),
      .m_axi_awburst_o         (m_axi_awburst_o),
      .m_axi_awcache_o         (m_axi_awcache_o),
      .m_axi_awprot_o          (m_axi_awprot_o),
      .m_axi_awvalid_o         (m_axi_awvalid_o),
      .m_axi_awready_i         (m_axi_awready_i),
      .m_axi_wdata_o           (m_axi_wdata_o),
      .m_axi_wstrb_o           (m_axi_wstrb_o),
      .m_axi_wlast_o           (m_axi_wlast_o),
      .m_axi_wvalid_o          (m_axi_wvalid_o),
      .m_axi_wready_i          (m_axi_wready_i),
      .m_axi_bid_i             (m_axi_bid_i),
      .m_axi_bresp_i           (m_axi_bresp_i),
      .m_axi_bvalid_i          (m_axi_bvalid_i),
      .m_axi_bready_o          (m_axi_bready_o)
  );

endmodule
