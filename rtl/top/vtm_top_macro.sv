// vtm_top_macro: the macro-cell configuration: two QR engines, four lanes, K up to 16, up to
//   256-QAM, eight rings, 128-bit AXI, 2048-entry trace, 128-entry output reorder.
// Function: sets the parameters of vtm_top; ports as vtm_top.
// Latency, handshakes: as vtm_top.
module vtm_top_macro
  import vtm_pkg::*;
(
    // Core clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // APB clock and reset
    input  logic                 pclk_i,
    input  logic                 presetn_i,
    // DFT
    input  logic                 test_mode_i,
    // APB4 subordinate (pclk_i domain)
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [   APB_AW-1:0] paddr_i,
    input  logic [   APB_DW-1:0] pwdata_i,
    input  logic [          3:0] pstrb_i,
    input  logic [          2:0] pprot_i,
    output logic [   APB_DW-1:0] prdata_o,
    output logic                 pready_o,
    output logic                 pslverr_o,
    // AXI4 manager: write address channel
    output logic [AXI_WID_W-1:0] m_axi_awid_o,
    output logic [   AXI_AW-1:0] m_axi_awaddr_o,
    output logic [          7:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    output logic [          3:0] m_axi_awcache_o,
    output logic [          2:0] m_axi_awprot_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    // AXI4 manager: write data channel
    output logic [      128-1:0] m_axi_wdata_o,
    output logic [    128/8-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    // AXI4 manager: write response channel
    input  logic [AXI_WID_W-1:0] m_axi_bid_i,
    input  logic [          1:0] m_axi_bresp_i,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    // AXI4 manager: read address channel
    output logic [AXI_RID_W-1:0] m_axi_arid_o,
    output logic [   AXI_AW-1:0] m_axi_araddr_o,
    output logic [          7:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic [          3:0] m_axi_arcache_o,
    output logic [          2:0] m_axi_arprot_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    // AXI4 manager: read data channel
    input  logic [AXI_RID_W-1:0] m_axi_rid_i,
    input  logic [      128-1:0] m_axi_rdata_i,
    input  logic [          1:0] m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,
    // Level interrupts (clk_i domain)
    output logic                 irq_done_o,
    output logic                 irq_error_o,
    output logic                 irq_cnt_ovf_o,
    output logic                 irq_trace_full_o
);

  vtm_top #(
      .NUM_QR       (2),
      .NUM_LANES    (4),
      .K_MAX        (16),
      .MOD_MAX      (MOD_QAM256),
      .NUM_RINGS    (8),
      .AXI_DW       (128),
      .TRACE_DEPTH  (2048),
      .REORDER_DEPTH(128),
      .LANE_DEPTH   (2),
      .SLOTS        (12),
      .REC_DEPTH    (8)
  ) u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pclk_i          (pclk_i),
      .presetn_i       (presetn_i),
      .test_mode_i     (test_mode_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .irq_done_o      (irq_done_o),
      .irq_error_o     (irq_error_o),
      .irq_cnt_ovf_o   (irq_cnt_ovf_o),
      .irq_trace_full_o(irq_trace_full_o)
  );

endmodule
