// tb_lane: unit testbench top of vtm_lane (doc/spec/detect.rst).
// Function: 500 MHz clock, active-low reset, the lane, its port bundle tb_lane_if (with the
//   internal points it observes: FIFO pop, survivor list, chosen DPs), the generic handshake
//   checker on the output, a cycle watchdog and lane_test running the test named by +TEST=<name>
//   (default all); prints TEST PASSED or TEST FAILED. The watchdog fails the run when the test
//   has not finished after +WATCHDOG=<cycles> clock cycles (default 2000000).
// Latency: none (testbench).
// Handshakes: dist_lane_* credit-based, lane_rob_* valid/ready.
module tb_lane #(
    parameter int unsigned K_MAX = 16,
    parameter vtm_pkg::vtm_mod_e MOD_MAX = vtm_pkg::MOD_QAM256,
    parameter int unsigned IN_DEPTH = 2
);
  import vtm_pkg::*;
  import tb_lane_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  tb_lane_if u_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  vtm_lane #(
      .K_MAX(K_MAX),
      .MOD_MAX(MOD_MAX),
      .IN_DEPTH(IN_DEPTH)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .dist_lane_valid_i (u_if.dist_lane_valid),
      .dist_lane_data_i  (u_if.dist_lane_data),
      .lane_dist_credit_o(u_if.lane_dist_credit),
      .kill_mask_i       (u_if.kill_mask),
      .lane_rob_valid_o  (u_if.lane_rob_valid),
      .lane_rob_ready_i  (u_if.lane_rob_ready),
      .lane_rob_data_o   (u_if.lane_rob_data)
  );

  // Observed inside the lane (read only).
  assign u_if.fifo_pop  = u_dut.fifo_pop;
  assign u_if.fifo_vid  = u_dut.vid_q;
  assign u_if.surv      = u_dut.u_llr.llr_cap_surv_o;
  assign u_if.cdp_valid = u_dut.u_llr.dp_llr_cdp_valid_i;
  assign u_if.cdp_ready = u_dut.u_llr.dp_llr_cdp_ready_o;
  assign u_if.cdp       = u_dut.u_llr.dp_llr_cdp_i;

  vtm_hs_chk #(
      .WIDTH($bits(vtm_lane_out_t))
  ) u_out_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(u_if.lane_rob_valid),
      .ready_i(u_if.lane_rob_ready),
      .data_i (u_if.lane_rob_data)
  );

  initial begin
    longint unsigned limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 2000000;
    repeat (limit) @(posedge clk);
    $display("TEST ERROR: cycle watchdog: the test did not finish in %0d cycles", limit);
    $display("TEST FAILED");
    $fatal(1, "lane test: cycle watchdog");
  end

  initial begin
    lane_test test;
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    rst_n = 1'b0;
    test  = new(u_if, IN_DEPTH, K_MAX, int'(MOD_MAX));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    test.run(name);
    if (test.passed()) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "lane test failed");
    end
  end
endmodule
