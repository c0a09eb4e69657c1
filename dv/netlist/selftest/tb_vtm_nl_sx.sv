// tb_vtm_nl_sx: test of vtm_nl_sx for make netlist-selftest: all 16 inputs, each output compared
//   with its value computed from the specification of a select (unsigned, zero-extended) in
//   integer arithmetic. Prints each mismatch, then TEST PASSED, or TEST FAILED and stops with
//   $fatal.
// Latency: none (testbench).
// Handshakes: none.
module tb_vtm_nl_sx;
  import vtm_nl_sx_pkg::*;

  vtm_nl_s4_t        a;
  logic        [7:0] sel;
  logic        [7:0] bits;
  int unsigned       errors;

  vtm_nl_sx u_dut (
      .a_i  (a),
      .sel_o(sel),
      .bit_o(bits)
  );

  initial begin
    errors = 0;
    for (int unsigned v = 0; v < 16; v++) begin
      a = vtm_nl_s4_t'(v);
      #1;
      if (int'(sel) != int'(v)) begin
        $display("mismatch: a = %0d, sel_o = %0d, expected %0d", v, sel, v);
        errors++;
      end
      if (int'(bits) != int'(v / 8)) begin
        $display("mismatch: a = %0d, bit_o = %0d, expected %0d", v, bits, v / 8);
        errors++;
      end
    end
    if (errors != 0) begin
      $display("TEST FAILED (%0d mismatches)", errors);
      $fatal(1, "vtm_nl_sx: %0d mismatches", errors);
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
