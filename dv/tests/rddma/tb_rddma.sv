// tb_rddma: unit testbench top of vtm_rd_dma (unit page "vtm_rd_dma (Read DMA)"; interface
// chapter, sections "Read path" and "AXI4 rules of the DMA units").
// Function: 500 MHz clock, the unit at AXI_DW and NUM_QR (its checker vtm_rd_dma_chk bound by
//   vtm_rd_dma_bind), the port bundle tb_rddma_if (ports of a narrower unit on its low bits),
//   and the test named by +TEST= seeded by +SEED= (rddma_test lists them). A cycle watchdog
//   (+MAX_CYCLES=, default 2,000,000) fails a test that does not end. Prints TEST PASSED or
//   TEST FAILED.
// Latency: none (testbench).
// Handshakes: those of the unit.
module tb_rddma #(
    parameter int unsigned AXI_DW = 128,
    parameter int unsigned NUM_QR = 2
);
  import vtm_pkg::*;
  import tb_rddma_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #1ns clk = ~clk;

  tb_rddma_if u_if (.clk(clk));

  logic [AXI_DW-1:0] desc_data;
  logic [AXI_DW-1:0] tb_data;
  logic [NUM_QR-1:0] tb_valid;

  vtm_rd_dma #(
      .AXI_DW(AXI_DW),
      .NUM_QR(NUM_QR)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (u_if.rst_n),
      .regs_rd_arcache_i  (u_if.arcache_reg),
      .regs_rd_arprot_i   (u_if.arprot_reg),
      .jm_rd_fetch_valid_i(u_if.cmd_valid),
      .jm_rd_fetch_ready_o(u_if.cmd_ready),
      .jm_rd_fetch_i      (u_if.cmd),
      .rd_jm_desc_valid_o (u_if.desc_valid),
      .rd_jm_desc_ready_i (u_if.desc_ready),
      .rd_jm_desc_beat_o  (u_if.desc_beat),
      .rd_jm_desc_data_o  (desc_data),
      .rd_jm_err_valid_o  (u_if.err_valid),
      .rd_jm_err_o        (u_if.err),
      .rd_tb_valid_o      (tb_valid),
      .rd_tb_beat_o       (u_if.tb_beat),
      .rd_tb_data_o       (tb_data),
      .m_axi_arid_o       (u_if.arid),
      .m_axi_araddr_o     (u_if.araddr),
      .m_axi_arlen_o      (u_if.arlen),
      .m_axi_arsize_o     (u_if.arsize),
      .m_axi_arburst_o    (u_if.arburst),
      .m_axi_arcache_o    (u_if.arcache),
      .m_axi_arprot_o     (u_if.arprot),
      .m_axi_arvalid_o    (u_if.arvalid),
      .m_axi_arready_i    (u_if.arready),
      .m_axi_rid_i        (u_if.rid),
      .m_axi_rdata_i      (u_if.rdata[AXI_DW-1:0]),
      .m_axi_rresp_i      (u_if.rresp),
      .m_axi_rlast_i      (u_if.rlast),
      .m_axi_rvalid_i     (u_if.rvalid),
      .m_axi_rready_o     (u_if.rready)
  );

  assign u_if.desc_data = AXI_DW_MAX'(desc_data);
  assign u_if.tb_data   = AXI_DW_MAX'(tb_data);
  assign u_if.tb_valid  = QR_LIMIT'(tb_valid);

  // Cycle watchdog: a test still running after max_cycles clock cycles fails.
  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2000000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST ERROR: watchdog, test still running after %0d cycles", max_cycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  initial begin
    rddma_test test;
    string name;
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "tb_rddma_random";
    if ((AXI_DW == 64) != (name.len() > 5 && name.substr(
            name.len() - 5, name.len() - 1
        ) == "_dw64")) begin
      $display("%s does not run on the AXI_DW=%0d build", name, AXI_DW);
      $display("TEST FAILED");
      $fatal(1, "wrong build");
    end
    test = new(u_if, name, seed, AXI_DW, NUM_QR);
    test.run();
  end
endmodule
