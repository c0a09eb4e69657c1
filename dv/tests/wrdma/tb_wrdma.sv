// tb_wrdma: unit testbench top of vtm_wr_dma (unit page "vtm_wr_dma (Write DMA)"; interfaces
// chapter; memory formats chapter, "LLRs" and "Status word"; descriptors chapter, status word
// and errors).
// Function: 500 MHz clock, asynchronous active-low reset for the first 8 cycles, the unit at
//   parameter AXI_DW with its bound checker (vtm_wr_dma_chk by vtm_wr_dma_bind), the port
//   bundle tb_wrdma_if, and the test named by +TEST= seeded by +SEED=: tb_wrdma_random,
//   tb_wrdma_axi, tb_wrdma_status, tb_wrdma_kill, tb_wrdma_err, tb_wrdma_bp, tb_wrdma_stream,
//   tb_wrdma_idle (the same names with _dw64 for an AXI_DW = 64 build). A cycle watchdog
//   (+MAX_CYCLES=, default 400,000) fails a test that does not end. Prints TEST PASSED or TEST
//   FAILED.
// Latency: none (testbench).
// Handshakes: rob_wr, jm_wr_status, AXI AW/W/B valid/ready; retire and acknowledge pulses.
module tb_wrdma #(
    parameter int unsigned AXI_DW = 128
);
  import vtm_pkg::*;
  import tb_wrdma_pkg::*;

  logic clk;
  logic rst_n;
  logic [AXI_DW-1:0] wdata;
  logic [AXI_DW/8-1:0] wstrb;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  tb_wrdma_if u_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  vtm_wr_dma #(
      .AXI_DW(AXI_DW)
  ) u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .regs_wr_awcache_i       (u_if.attr_awcache),
      .regs_wr_awprot_i        (u_if.attr_awprot),
      .kill_mask_i             (u_if.kill_mask),
      .rob_wr_valid_i          (u_if.rob_valid),
      .rob_wr_ready_o          (u_if.rob_ready),
      .rob_wr_vec_i            (u_if.rob_vec),
      .jm_wr_status_valid_i    (u_if.st_valid),
      .jm_wr_status_ready_o    (u_if.st_ready),
      .jm_wr_status_i          (u_if.st),
      .wr_jm_retire_valid_o    (u_if.ret_valid),
      .wr_jm_retire_o          (u_if.ret),
      .wr_jm_status_ack_valid_o(u_if.ack_valid),
      .wr_jm_status_ack_o      (u_if.ack),
      .m_axi_awid_o            (u_if.awid),
      .m_axi_awaddr_o          (u_if.awaddr),
      .m_axi_awlen_o           (u_if.awlen),
      .m_axi_awsize_o          (u_if.awsize),
      .m_axi_awburst_o         (u_if.awburst),
      .m_axi_awcache_o         (u_if.awcache),
      .m_axi_awprot_o          (u_if.awprot),
      .m_axi_awvalid_o         (u_if.awvalid),
      .m_axi_awready_i         (u_if.awready),
      .m_axi_wdata_o           (wdata),
      .m_axi_wstrb_o           (wstrb),
      .m_axi_wlast_o           (u_if.wlast),
      .m_axi_wvalid_o          (u_if.wvalid),
      .m_axi_wready_i          (u_if.wready),
      .m_axi_bid_i             (u_if.bid),
      .m_axi_bresp_i           (u_if.bresp),
      .m_axi_bvalid_i          (u_if.bvalid),
      .m_axi_bready_o          (u_if.bready)
  );

  assign u_if.wdata = 128'(wdata);
  assign u_if.wstrb = 16'(wstrb);

  // Cycle watchdog: a test still running after max_cycles clock cycles fails.
  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST ERROR: watchdog, test still running after %0d cycles", max_cycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  initial begin
    wrdma_test_base test;
    wrdma_test_random t_random;
    wrdma_test_axi t_axi;
    wrdma_test_status t_status;
    wrdma_test_kill t_kill;
    wrdma_test_err t_err;
    wrdma_test_bp t_bp;
    wrdma_test_stream t_stream;
    wrdma_test_idle t_idle;
    string name;
    string base;
    int seed;
    rst_n = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "tb_wrdma_random";
    $display("%s: AXI_DW=%0d seed %0d", name, AXI_DW, seed);
    base = name;
    if (name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_dw64") begin
      base = name.substr(0, name.len() - 6);
      if (AXI_DW != 64) begin
        $display("%s needs an AXI_DW = 64 build", name);
        $display("TEST FAILED");
        $fatal(1, "wrong build");
      end
    end else if (AXI_DW != 128) begin
      $display("%s needs an AXI_DW = 128 build", name);
      $display("TEST FAILED");
      $fatal(1, "wrong build");
    end
    case (base)
      "tb_wrdma_random": begin
        t_random = new(u_if, AXI_DW, seed);
        test = t_random;
      end
      "tb_wrdma_axi": begin
        t_axi = new(u_if, AXI_DW, seed);
        test  = t_axi;
      end
      "tb_wrdma_status": begin
        t_status = new(u_if, AXI_DW, seed);
        test = t_status;
      end
      "tb_wrdma_kill": begin
        t_kill = new(u_if, AXI_DW, seed);
        test   = t_kill;
      end
      "tb_wrdma_err": begin
        t_err = new(u_if, AXI_DW, seed);
        test  = t_err;
      end
      "tb_wrdma_bp": begin
        t_bp = new(u_if, AXI_DW, seed);
        test = t_bp;
      end
      "tb_wrdma_stream": begin
        t_stream = new(u_if, AXI_DW, seed);
        test = t_stream;
      end
      "tb_wrdma_idle": begin
        t_idle = new(u_if, AXI_DW, seed);
        test   = t_idle;
      end
      default: begin
        $display("unknown test %s", name);
        $display("TEST FAILED");
        $fatal(1, "unknown test");
      end
    endcase
    test.test_name = name;
    fork
      test.run();
      begin
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    if (test.passed()) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s failed", name);
    end
  end
endmodule
