// vtm_cdc_handshake_gclk: global-clock helper of the vtm_cdc_handshake proof, read with
// read_verilog -formal (vtm_cdc_handshake.sby). The proof runs with SymbiYosys multiclock on:
// every flop of the design samples its clock once per step of the solver's global clock, and
// the two cell clocks are free inputs, so they run at any ratio and phase. This module gives the
// values of the two resets one global step earlier and a flag for the first step, which the
// reset assumptions of vtm_cdc_handshake_fv use.
module vtm_cdc_handshake_gclk (
  input  wire src_rst_ni,
  input  wire dst_rst_ni,
  output reg  first_q,
  output reg  src_rst_past_q,
  output reg  dst_rst_past_q
);

  initial first_q = 1'b1;
  initial src_rst_past_q = 1'b0;
  initial dst_rst_past_q = 1'b0;

  always @($global_clock) begin
    first_q        <= 1'b0;
    src_rst_past_q <= src_rst_ni;
    dst_rst_past_q <= dst_rst_ni;
  end

endmodule
