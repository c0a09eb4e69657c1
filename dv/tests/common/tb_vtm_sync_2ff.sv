// tb_vtm_sync_2ff: self-checking test of vtm_sync_2ff.
// d_i changes at random times on its own clock, never on an edge of clk_i. The model records d_i
// at each rising clk_i edge; q_o must equal the value recorded two edges earlier, and RESET_VALUE
// for the first two edges after a reset. Resets are asserted at random times.
module tb_vtm_sync_2ff #(
    parameter int unsigned SEED = 1
);

  localparam int unsigned WIDTH = 3;
  localparam logic [WIDTH-1:0] ResetValue = 3'b101;
  localparam int unsigned Cycles = 20000;

  logic                    clk;
  logic                    rst_n;
  logic        [WIDTH-1:0] d;
  logic        [WIDTH-1:0] q;

  logic        [WIDTH-1:0] hist      [2];
  int unsigned             edges;
  int unsigned             rng_state;
  int unsigned             errors;
  int unsigned             checks;
  int unsigned             resets;

  vtm_sync_2ff #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(ResetValue)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q)
  );

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  initial begin
    clk = 1'b0;
    forever #4 clk = ~clk;
  end

  // Source domain: changes at odd times, clk_i edges are at multiples of 4.
  initial begin
    d = '0;
    #1;
    forever begin
      #(2 * (1 + (rnd() % 8)));
      d = WIDTH'(rnd());
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      edges = 0;
    end else begin
      if (edges >= 2) begin
        if (q !== hist[1]) begin
          $error("q %b, d two edges earlier %b", q, hist[1]);
          errors++;
        end
        checks++;
      end else if (q !== ResetValue) begin
        $error("q %b during the first edges after reset", q);
        errors++;
      end
      hist[1] = hist[0];
      hist[0] = d;
      edges++;
    end
  end

  initial begin
    rng_state = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    errors = 0;
    checks = 0;
    resets = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (Cycles) begin
      @(posedge clk);
      if ((rnd() % 1000) == 0) begin
        #1 rst_n = 1'b0;
        #1;
        if (q !== ResetValue) begin
          $error("q %b right after the reset edge", q);
          errors++;
        end
        resets++;
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end
    if (checks < Cycles / 2 || resets < 2) begin
      $error("too few checks: %0d, resets %0d", checks, resets);
      errors++;
    end
    $display("tb_vtm_sync_2ff SEED=%0d: %0d checks, %0d resets", SEED, checks, resets);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_vtm_sync_2ff failed");
    end
  end

endmodule
