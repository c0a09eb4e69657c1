// tb_tilebuf: unit testbench top of vtm_tile_buf (unit page "vtm_tile_buf (Tile buffer)").
// Function: 500 MHz clock, active-low reset, the tile buffer at parameters AXI_DW and SLOTS with
//   its bound checker, the port bundle tb_tilebuf_if, the generic handshake checker on the QR
//   and replay ports, and the test named by +TEST= (tb_tilebuf and tb_tilebuf_dw64: functional;
//   tb_tilebuf_perf and tb_tilebuf_perf_dw64: latency and interval; tb_tilebuf_reset and
//   tb_tilebuf_reset_dw64: reset under traffic; tb_tilebuf_y and tb_tilebuf_y_dw64: TILE_Y and
//   TILE_H tiles mixed; tb_tilebuf_y_reset and tb_tilebuf_y_reset_dw64: the same with resets
//   under traffic) seeded by +SEED=; a cycle watchdog (+MAX_CYCLES=, default 2,000,000) fails a
//   test that does not end; prints TEST PASSED or TEST FAILED.
// Latency: none (testbench).
// Handshakes: jm_tb_cmd_*, tb_qr_* and tb_rep_* valid/ready; rd_tb_* and tb_jm_slot_free
//   pulses.
module tb_tilebuf #(
    parameter int unsigned AXI_DW = 128,
    parameter int unsigned SLOTS  = 2
);
  import vtm_pkg::*;
  import tb_tilebuf_pkg::*;

  logic clk;
  logic rst_n;
  logic por_n;  // reset at the start of the simulation

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  tb_tilebuf_if u_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rst_n = por_n & u_if.rst_req_n;

  vtm_tile_buf #(
      .AXI_DW(AXI_DW),
      .SLOTS (SLOTS)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .jm_tb_cmd_valid_i     (u_if.jm_tb_cmd_valid),
      .jm_tb_cmd_ready_o     (u_if.jm_tb_cmd_ready),
      .jm_tb_cmd_i           (u_if.jm_tb_cmd),
      .rd_tb_valid_i         (u_if.rd_tb_valid),
      .rd_tb_beat_i          (u_if.rd_tb_beat),
      .rd_tb_data_i          (u_if.rd_tb_data[AXI_DW-1:0]),
      .tb_jm_slot_free_o     (u_if.tb_jm_slot_free),
      .tb_jm_slot_free_slot_o(u_if.tb_jm_slot_free_slot),
      .tb_qr_valid_o         (u_if.tb_qr_valid),
      .tb_qr_ready_i         (u_if.tb_qr_ready),
      .tb_qr_data_o          (u_if.tb_qr_data),
      .tb_rep_valid_o        (u_if.tb_rep_valid),
      .tb_rep_ready_i        (u_if.tb_rep_ready),
      .tb_rep_data_o         (u_if.tb_rep_data)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_qr_in_t))
  ) u_qr_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(u_if.tb_qr_valid),
      .ready_i(u_if.tb_qr_ready),
      .data_i (u_if.tb_qr_data)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_rep_in_t))
  ) u_rep_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(u_if.tb_rep_valid),
      .ready_i(u_if.tb_rep_ready),
      .data_i (u_if.tb_rep_data)
  );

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
    tilebuf_test_base test;
    tilebuf_test_func t_func;
    tilebuf_test_perf t_perf;
    tilebuf_test_reset t_reset;
    tilebuf_test_mixed t_mixed;
    string name;
    int seed;
    por_n = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "tb_tilebuf";
    void'($urandom(seed));
    $display("%s: AXI_DW=%0d SLOTS=%0d seed %0d", name, AXI_DW, SLOTS, seed);
    if (name == "tb_tilebuf_perf" || name == "tb_tilebuf_perf_dw64") begin
      t_perf = new(u_if, AXI_DW / 32, SLOTS);
      test   = t_perf;
    end else if (name == "tb_tilebuf_reset" || name == "tb_tilebuf_reset_dw64") begin
      t_reset = new(u_if, AXI_DW / 32, SLOTS);
      test = t_reset;
    end else if (name == "tb_tilebuf" || name == "tb_tilebuf_dw64") begin
      t_func = new(u_if, AXI_DW / 32, SLOTS);
      test   = t_func;
    end else if (name == "tb_tilebuf_y" || name == "tb_tilebuf_y_dw64") begin
      t_mixed = new(u_if, AXI_DW / 32, SLOTS, 0);
      test = t_mixed;
    end else if (name == "tb_tilebuf_y_reset" || name == "tb_tilebuf_y_reset_dw64") begin
      t_mixed = new(u_if, AXI_DW / 32, SLOTS, 1);
      test = t_mixed;
    end else begin
      $display("unknown test %s", name);
      $display("TEST FAILED");
      $fatal(1, "unknown test");
    end
    test.test_name = name;
    repeat (4) @(posedge clk);
    por_n <= 1'b1;
    test.run();
    if (test.passed()) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s failed", name);
    end
  end
endmodule
