// tb_vtm_rst_sync: self-checking test of vtm_rst_sync.
// rst_ni is asserted and released at random times between clock edges. Checked: rst_no falls
// together with rst_ni (before the next edge), rises on exactly the second rising edge after
// rst_ni rises and not before, and in test mode follows rst_ni at once in both directions.
module tb_vtm_rst_sync #(
    parameter int unsigned SEED = 1
);

  localparam int unsigned Pulses = 2000;

  logic        clk;
  logic        rst_n;
  logic        test_mode;
  logic        rst_out_n;

  int unsigned rng_state;
  int unsigned errors;
  int unsigned releases;

  vtm_rst_sync u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(test_mode),
      .rst_no     (rst_out_n)
  );

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rng_state = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    errors = 0;
    releases = 0;
    test_mode = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int unsigned p = 0; p < Pulses; p++) begin
      test_mode = (p % 10) == 9;
      // Release between edges.
      #(1 + (rnd() % 8));
      rst_n = 1'b1;
      #0.1;
      if (test_mode) begin
        if (rst_out_n !== 1'b1) begin
          $error("test mode: rst_no %b after release", rst_out_n);
          errors++;
        end
      end else begin
        if (rst_out_n !== 1'b0) begin
          $error("rst_no released with rst_ni");
          errors++;
        end
        @(posedge clk);
        #0.1;
        if (rst_out_n !== 1'b0) begin
          $error("rst_no released after one edge");
          errors++;
        end
        @(posedge clk);
        #0.1;
        if (rst_out_n !== 1'b1) begin
          $error("rst_no %b after two edges", rst_out_n);
          errors++;
        end else begin
          releases++;
        end
      end
      repeat (rnd() % 5) @(posedge clk);
      // Assert between edges: rst_no must follow at once.
      #(1 + (rnd() % 8));
      rst_n = 1'b0;
      #0.1;
      if (rst_out_n !== 1'b0) begin
        $error("rst_no %b after rst_ni fell", rst_out_n);
        errors++;
      end
      repeat (1 + (rnd() % 3)) @(posedge clk);
    end
    if (releases < Pulses / 2) begin
      $error("too few releases: %0d", releases);
      errors++;
    end
    $display("tb_vtm_rst_sync SEED=%0d: %0d synchronous releases checked", SEED, releases);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_vtm_rst_sync failed");
    end
  end

endmodule
