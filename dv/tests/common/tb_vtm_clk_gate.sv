// tb_vtm_clk_gate: self-checking test of vtm_clk_gate.
// en_i and test_en_i change at random times inside the clock's low and high phases. The model
// takes en_i | test_en_i at each falling edge of clk_i; clk_o must then pulse on the next rising
// edge exactly when that value was 1, never rise while clk_i is low, and never be high while
// clk_i is low.
module tb_vtm_clk_gate #(
    parameter int unsigned SEED = 1
);

  localparam int unsigned Cycles = 20000;

  logic        clk;
  logic        clk_gated;
  logic        en;
  logic        test_en;

  bit          model_en;
  bit          model_known;
  int unsigned rng_state;
  int unsigned errors;
  int unsigned gated_edges;
  int unsigned expected_edges;

  vtm_clk_gate u_dut (
      .clk_i    (clk),
      .clk_o    (clk_gated),
      .en_i     (en),
      .test_en_i(test_en)
  );

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  initial begin
    clk = 1'b0;
    forever #10 clk = ~clk;
  end

  always @(negedge clk) begin
    model_en    = en | test_en;
    model_known = 1'b1;
  end

  always @(posedge clk_gated) begin
    gated_edges++;
  end

  // Sample inside each phase (clock edges at multiples of 10).
  always @(posedge clk) begin
    #5;
    if (model_known) begin
      if (clk_gated !== model_en) begin
        $error("high phase: clk_o %b, enable captured %b", clk_gated, model_en);
        errors++;
      end
      if (model_en) begin
        expected_edges++;
      end
    end
  end

  always @(negedge clk) begin
    #5;
    if (model_known && clk_gated !== 1'b0) begin
      $error("clk_o %b while clk_i is low", clk_gated);
      errors++;
    end
  end

  initial begin
    rng_state = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    errors = 0;
    gated_edges = 0;
    expected_edges = 0;
    model_known = 1'b0;
    en = 1'b0;
    test_en = 1'b0;
    #1;
    repeat (Cycles) begin
      // Change the enables at odd times: never on a clock edge.
      #(2 * (1 + (rnd() % 20)));
      en = (rnd() % 2) != 0;
      test_en = (rnd() % 8) == 0;
    end
    if (!model_known || expected_edges < Cycles / 4 || gated_edges + 1 < expected_edges
        || gated_edges > expected_edges + 1) begin
      $error("clk_o edges %0d, expected %0d", gated_edges, expected_edges);
      errors++;
    end
    $display("tb_vtm_clk_gate SEED=%0d: %0d gated edges, %0d expected", SEED, gated_edges,
             expected_edges);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_vtm_clk_gate failed");
    end
  end

endmodule
