// fakeram7_256x32: simulation model of the asap7 platform's 256-word, 32-bit single-port
//   RAM macro, for the layout flow's RAM wrapper syn/ram/vtm_ram_1p.sv. The flow itself takes
//   the macro from its Liberty and LEF views; this model gives the netlist its function in
//   simulation.
// Function: one access per clk edge when ce_in: a write of wd_in (we_in) or a read. No write
//   mask.
// Latency: rd_out holds the read word after the clk edge of the read, until the next read (a
//   write leaves it unchanged).
// Handshakes: none. No reset: the contents are undefined until written.
module fakeram7_256x32 (
    input  logic          clk,
    // Access port
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [ 8-1:0] addr_in,
    input  logic [32-1:0] wd_in,
    output logic [32-1:0] rd_out
);

  logic [32-1:0] mem_q[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

endmodule
