// vtm_clk_gate (layout-flow view): clock gate wrapper mapped to the platform's integrated clock
//   gate cell.
// Function: clk_o = clk_i gated by en_i | test_en_i, through the flow's OPENROAD_CLKGATE
//   module (syn/config/common.mk defines OPENROAD_CLKGATE, so the platform's map file makes it
//   its integrated clock gate cell, a latch transparent while clk_i is low and an AND). The
//   test enable is ORed into the functional enable (the map file ties the cell's test pin low).
//   Replaces rtl/common/vtm_clk_gate.sv, the behavioural model, in the layout flow only.
// Latency: en_i set up before a rising edge of clk_i gates the high phase that starts there
//   (the cell's clock-gating check); the behavioural model samples at the falling edge, a
//   stricter condition, so simulation never passes an enable the cell would miss.
// Handshakes: none. No reset.
module vtm_clk_gate (
    // Clock in and gated clock out
    input  logic clk_i,
    output logic clk_o,
    // Functional and test enable
    input  logic en_i,
    input  logic test_en_i
);

  OPENROAD_CLKGATE u_icg (
      .CK (clk_i),
      .E  (en_i | test_en_i),
      .GCK(clk_o)
  );

endmodule
