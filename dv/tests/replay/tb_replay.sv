// tb_replay: unit testbench top of vtm_rot_replay (specification chapter "QR decomposition by
// CORDIC", section "Direction record", paragraph "Replay"; unit page "vtm_rot_replay (Rotation
// replay)").
// Function: 500 MHz clock, active-low reset, the unit at parameter REC_DEPTH (with its bound
//   checker), the port bundle tb_replay_if, the generic handshake checker on all three ports,
//   and the test named by +TEST= seeded by +SEED=: tb_replay_directed, tb_replay_random,
//   tb_replay_late, tb_replay_gen, tb_replay_stall, tb_replay_reset, tb_replay_perf (the same
//   with a suffix _rd4 for a REC_DEPTH = 4 build). A cycle watchdog (+MAX_CYCLES=, default
//   3,000,000) fails a test that does not end. Prints TEST PASSED or TEST FAILED.
// Latency: none (testbench).
// Handshakes: qr_rep_*, tb_rep_* and rep_dist_* valid/ready.
module tb_replay #(
    parameter int unsigned REC_DEPTH = 8
);
  import vtm_pkg::*;
  import tb_replay_pkg::*;

  logic clk;
  logic rst_n;
  logic por_n;  // reset at the start of the simulation

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  tb_replay_if u_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rst_n = por_n & u_if.rst_req_n;

  vtm_rot_replay #(
      .REC_DEPTH(REC_DEPTH)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .qr_rep_valid_i  (u_if.qr_rep_valid),
      .qr_rep_ready_o  (u_if.qr_rep_ready),
      .qr_rep_rec_i    (vtm_qr_pkg::vtm_dirrec_t'(u_if.qr_rep_rec)),
      .qr_rep_hdr_i    (u_if.qr_rep_hdr),
      .tb_rep_valid_i  (u_if.tb_rep_valid),
      .tb_rep_ready_o  (u_if.tb_rep_ready),
      .tb_rep_data_i   (u_if.tb_rep_data),
      .rep_dist_valid_o(u_if.rep_dist_valid),
      .rep_dist_ready_i(u_if.rep_dist_ready),
      .rep_dist_data_o (u_if.rep_dist_data)
  );

  vtm_hs_chk #(
      .WIDTH(DIRREC_BITS + $bits(vtm_tile_hdr_t))
  ) u_rec_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(u_if.qr_rep_valid),
      .ready_i(u_if.qr_rep_ready),
      .data_i ({u_if.qr_rep_hdr, u_if.qr_rep_rec})
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_rep_in_t))
  ) u_in_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(u_if.tb_rep_valid),
      .ready_i(u_if.tb_rep_ready),
      .data_i (u_if.tb_rep_data)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_rep_vec_t))
  ) u_out_chk (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(u_if.rep_dist_valid),
      .ready_i(u_if.rep_dist_ready),
      .data_i (u_if.rep_dist_data)
  );

  // The record layout of the specification has 554 bits.
  if ($bits(vtm_qr_pkg::vtm_dirrec_t) != DIRREC_BITS) begin : gen_rec_width_check
    $error(
        "tb_replay: vtm_dirrec_t has %0d bits, the specification 554",
        $bits(
            vtm_qr_pkg::vtm_dirrec_t
        )
    );
  end

  // Cycle watchdog: a test still running after max_cycles clock cycles fails.
  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3000000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST ERROR: watchdog, test still running after %0d cycles", max_cycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  initial begin
    rep_test_base test;
    rep_test_directed t_dir;
    rep_test_random t_rand;
    rep_test_late t_late;
    rep_test_gen t_gen;
    rep_test_stall t_stall;
    rep_test_reset t_reset;
    rep_test_perf t_perf;
    string name;
    string base;
    int seed;
    por_n = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "tb_replay_random";
    void'($urandom(seed));
    $display("%s: REC_DEPTH=%0d seed %0d", name, REC_DEPTH, seed);
    base = name;
    if (name.len() > 4 && name.substr(name.len() - 4, name.len() - 1) == "_rd4") begin
      base = name.substr(0, name.len() - 5);
      if (REC_DEPTH != 4) begin
        $display("%s needs a REC_DEPTH = 4 build", name);
        $display("TEST FAILED");
        $fatal(1, "wrong build");
      end
    end
    case (base)
      "tb_replay_directed": begin
        t_dir = new(u_if, REC_DEPTH);
        test  = t_dir;
      end
      "tb_replay_random": begin
        t_rand = new(u_if, REC_DEPTH);
        test   = t_rand;
      end
      "tb_replay_late": begin
        t_late = new(u_if, REC_DEPTH);
        test   = t_late;
      end
      "tb_replay_gen": begin
        t_gen = new(u_if, REC_DEPTH);
        test  = t_gen;
      end
      "tb_replay_stall": begin
        t_stall = new(u_if, REC_DEPTH);
        test = t_stall;
      end
      "tb_replay_reset": begin
        t_reset = new(u_if, REC_DEPTH);
        test = t_reset;
      end
      "tb_replay_perf": begin
        t_perf = new(u_if, REC_DEPTH);
        test   = t_perf;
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
