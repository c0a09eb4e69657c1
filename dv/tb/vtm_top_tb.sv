`timescale 1ns / 1ps
// vtm_top_tb: top-level testbench of the block. The DUT is the macro-cell configuration wrapper
// vtm_top_macro, or vtm_top_testchip when compiled with +define+VTM_TB_TESTCHIP. Core clock
// 500 MHz; APB clock about 97 MHz, asynchronous to it. Plusargs: +TEST=<name> (a class of
// dv/tests/top), +SEED=<n>, +VERBOSE,
// +WATCHDOG=<core cycles> (overrides the test's watchdog).
module vtm_top_tb;
  import vtm_pkg::*;
  import vtm_tb_pkg::*;
  import vtm_top_tests_pkg::*;

`ifdef VTM_TB_TESTCHIP
  localparam bit TestChip = 1'b1;
  localparam int unsigned AxiDw = 64;
  `define VTM_TB_DUT vtm_top_testchip
`else
  localparam bit TestChip = 1'b0;
  localparam int unsigned AxiDw = 128;
  `define VTM_TB_DUT vtm_top_macro
`endif

  logic clk = 1'b0;
  logic pclk = 1'b0;
  always #1 clk = ~clk;
  always #5.17 pclk = ~pclk;

  vtm_ctl_if ctl (
      .clk_i (clk),
      .pclk_i(pclk)
  );
  vtm_axi_if #(
      .AXI_DW(AXI_DW_MAX)
  ) axi (
      .clk_i  (clk),
      .rst_ni (ctl.rst_n),
      .cycle_i(ctl.cycle)
  );
  vtm_apb_if apb (
      .pclk_i   (pclk),
      .presetn_i(ctl.presetn)
  );
  vtm_irq_if irq (
      .clk_i  (clk),
      .rst_ni (ctl.rst_n),
      .cycle_i(ctl.cycle)
  );

  // The interface carries the widest bus; the DUT uses the low AxiDw bits.
  logic [  AxiDw-1:0] dut_wdata;
  logic [AxiDw/8-1:0] dut_wstrb;
  assign axi.wdata = AXI_DW_MAX'(dut_wdata);
  assign axi.wstrb = (AXI_DW_MAX / 8)'(dut_wstrb);

  `VTM_TB_DUT u_dut (
      .clk_i           (clk),
      .rst_ni          (ctl.rst_n),
      .pclk_i          (pclk),
      .presetn_i       (ctl.presetn),
      .test_mode_i     (ctl.test_mode),
      .psel_i          (apb.psel),
      .penable_i       (apb.penable),
      .pwrite_i        (apb.pwrite),
      .paddr_i         (apb.paddr),
      .pwdata_i        (apb.pwdata),
      .pstrb_i         (apb.pstrb),
      .pprot_i         (apb.pprot),
      .prdata_o        (apb.prdata),
      .pready_o        (apb.pready),
      .pslverr_o       (apb.pslverr),
      .m_axi_awid_o    (axi.awid),
      .m_axi_awaddr_o  (axi.awaddr),
      .m_axi_awlen_o   (axi.awlen),
      .m_axi_awsize_o  (axi.awsize),
      .m_axi_awburst_o (axi.awburst),
      .m_axi_awcache_o (axi.awcache),
      .m_axi_awprot_o  (axi.awprot),
      .m_axi_awvalid_o (axi.awvalid),
      .m_axi_awready_i (axi.awready),
      .m_axi_wdata_o   (dut_wdata),
      .m_axi_wstrb_o   (dut_wstrb),
      .m_axi_wlast_o   (axi.wlast),
      .m_axi_wvalid_o  (axi.wvalid),
      .m_axi_wready_i  (axi.wready),
      .m_axi_bid_i     (axi.bid),
      .m_axi_bresp_i   (axi.bresp),
      .m_axi_bvalid_i  (axi.bvalid),
      .m_axi_bready_o  (axi.bready),
      .m_axi_arid_o    (axi.arid),
      .m_axi_araddr_o  (axi.araddr),
      .m_axi_arlen_o   (axi.arlen),
      .m_axi_arsize_o  (axi.arsize),
      .m_axi_arburst_o (axi.arburst),
      .m_axi_arcache_o (axi.arcache),
      .m_axi_arprot_o  (axi.arprot),
      .m_axi_arvalid_o (axi.arvalid),
      .m_axi_arready_i (axi.arready),
      .m_axi_rid_i     (axi.rid),
      .m_axi_rdata_i   (axi.rdata[AxiDw-1:0]),
      .m_axi_rresp_i   (axi.rresp),
      .m_axi_rlast_i   (axi.rlast),
      .m_axi_rvalid_i  (axi.rvalid),
      .m_axi_rready_o  (axi.rready),
      .irq_done_o      (irq.irq_done),
      .irq_error_o     (irq.irq_error),
      .irq_cnt_ovf_o   (irq.irq_cnt_ovf),
      .irq_trace_full_o(irq.irq_trace_full)
  );

  initial begin
    vtm_tb_cfg cfg;
    vtm_env env;
    vtm_test_base t;
    string name;
    int unsigned seed;
    longint unsigned wd;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($test$plusargs("VERBOSE")) vtm_tb_report::verbose = 1'b1;
    cfg = new(TestChip);
    cfg.seed = seed;
    env = new(cfg, axi, apb, irq, ctl);
    t = vtm_test_create(name, env);
    if (t != null && $value$plusargs("WATCHDOG=%d", wd)) t.watchdog_override = wd;
    if (t == null) begin
      $display("ERROR: no test named '%s'", name);
      $display("TEST FAILED");
      $fatal(1, "unknown test");
    end
    t.run();
  end
endmodule
