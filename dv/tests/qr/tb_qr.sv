// tb_qr: unit testbench top of vtm_qr_engine (specification chapter "QR decomposition by
// CORDIC"; unit page "vtm_qr_engine (QR engine)").
// Function: 500 MHz clock, active-low reset, the engine at parameter MOD_MAX (with its bound
//   checker where the design has one), the port bundle tb_qr_if, the generic handshake checker
//   on all three ports, and the test named by +TEST= seeded by +SEED=: tb_qr_directed,
//   tb_qr_random, tb_qr_stall, tb_qr_corner, tb_qr_perf, tb_qr_reset (the same with a suffix
//   _mod64 for a MOD_MAX = MOD_QAM64 build; tb_qr_mod64 is tb_qr_random there). A cycle watchdog
//   (+MAX_CYCLES=, default 2,000,000) fails a test that does not end. Prints TEST PASSED or
//   TEST FAILED.
// Latency: none (testbench).
// Handshakes: tb_qr_*, qr_dist_* and qr_rep_* valid/ready.
module tb_qr #(
    parameter vtm_pkg::vtm_mod_e MOD_MAX = vtm_pkg::MOD_QAM256
);
  import vtm_pkg::*;
  import tb_qr_pkg::*;

  logic clk;
  logic rst_n;
  logic por_n;  // reset at the start of the simulation

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  tb_qr_if u_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rst_n = por_n & u_if.rst_req_n;

  vtm_qr_engine #(
      .MOD_MAX(MOD_MAX)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tb_qr_valid_i  (u_if.tb_qr_valid),
      .tb_qr_ready_o  (u_if.tb_qr_ready),
      .tb_qr_data_i   (u_if.tb_qr_data),
      .qr_dist_valid_o(u_if.qr_dist_valid),
      .qr_dist_ready_i(u_if.qr_dist_ready),
      .qr_dist_data_o (u_if.qr_dist_data),
      .qr_rep_valid_o (u_if.qr_rep_valid),
      .qr_rep_ready_i (u_if.qr_rep_ready),
      .qr_rep_rec_o   (u_if.qr_rep_rec)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_qr_in_t))
  ) u_in_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(u_if.tb_qr_valid),
      .ready_i(u_if.tb_qr_ready),
      .data_i (u_if.tb_qr_data)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_qr_vec_t))
  ) u_dist_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(u_if.qr_dist_valid),
      .ready_i(u_if.qr_dist_ready),
      .data_i (u_if.qr_dist_data)
  );

  vtm_hs_chk #(
      .WIDTH(DIRREC_BITS)
  ) u_rep_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(u_if.qr_rep_valid),
      .ready_i(u_if.qr_rep_ready),
      .data_i (u_if.qr_rep_rec)
  );

  // The record layout of the specification has 554 bits.
  if ($bits(vtm_qr_pkg::vtm_dirrec_t) != DIRREC_BITS) begin : gen_rec_width_check
    $error(
        "tb_qr: vtm_dirrec_t has %0d bits, the specification 554", $bits(vtm_qr_pkg::vtm_dirrec_t)
    );
  end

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
    qr_test_base test;
    qr_test_directed t_dir;
    qr_test_random t_rand;
    qr_test_stall t_stall;
    qr_test_corner t_corner;
    qr_test_perf t_perf;
    qr_test_reset t_reset;
    string name;
    string base;
    int seed;
    por_n = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "tb_qr_random";
    void'($urandom(seed));
    $display("%s: MOD_MAX=%0d seed %0d", name, int'(MOD_MAX), seed);
    base = name;
    if (name == "tb_qr_mod64") base = "tb_qr_random";
    else if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_mod64") begin
      base = name.substr(0, name.len() - 7);
    end
    case (base)
      "tb_qr_directed": begin
        t_dir = new(u_if, int'(MOD_MAX));
        test  = t_dir;
      end
      "tb_qr_random": begin
        t_rand = new(u_if, int'(MOD_MAX));
        test   = t_rand;
      end
      "tb_qr_stall": begin
        t_stall = new(u_if, int'(MOD_MAX));
        test = t_stall;
      end
      "tb_qr_corner": begin
        t_corner = new(u_if, int'(MOD_MAX));
        test = t_corner;
      end
      "tb_qr_perf": begin
        t_perf = new(u_if, int'(MOD_MAX));
        test   = t_perf;
      end
      "tb_qr_reset": begin
        t_reset = new(u_if, int'(MOD_MAX));
        test = t_reset;
      end
      default: begin
        $display("unknown test %s", name);
        $display("TEST FAILED");
        $fatal(1, "unknown test");
      end
    endcase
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
