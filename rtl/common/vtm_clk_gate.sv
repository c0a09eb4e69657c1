// vtm_clk_gate: clock gate wrapper.
// Function: clk_o = clk_i & en_q, where en_q captures en_i | test_en_i on the falling edge of
//   clk_i, so clk_o has no glitch while clk_i is high. Behavioural model without a latch; the
//   layout flow maps the wrapper to the platform's integrated clock gate cell.
// Latency: en_i set up before a rising edge of clk_i gates the high phase that starts there.
// Handshakes: none. No reset: clk_o follows the first falling edge of clk_i.
module vtm_clk_gate (
    // Clock in and gated clock out
    input  logic clk_i,
    output logic clk_o,
    // Functional and test enable
    input  logic en_i,
    input  logic test_en_i
);

  logic en_q;

  always_ff @(negedge clk_i) begin
    en_q <= en_i | test_en_i;
  end

  assign clk_o = clk_i & en_q;

endmodule
