// vtm_nl_sx: self-test design of the netlist simulation (make netlist-selftest): selects of a
//   signed typedef'd vector, widened. A bit-select and a part-select are unsigned in
//   SystemVerilog, so both outputs are zero-extended: sel_o = {4'b0, a_i}, bit_o = {7'b0, a_i[3]}.
//   Yosys read_slang sign-extends both, Verilator zero-extends: the RTL passes its test, the
//   netlist fails it. This is the disagreement the netlist simulation exists to catch.
// Latency: combinational.
// Handshakes: none.
module vtm_nl_sx
  import vtm_nl_sx_pkg::*;
(
    input  vtm_nl_s4_t       a_i,
    // a_i[3:0], widened
    output logic       [7:0] sel_o,
    // a_i[3], widened
    output logic       [7:0] bit_o
);
  assign sel_o = a_i[3:0];
  assign bit_o = a_i[3];
endmodule
