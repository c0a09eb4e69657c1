// vtm_ram_1r1w: RAM wrapper with one write port and one read port on the same clock.
// Function: write when we_i, read when re_i, both in one cycle allowed; a read of the address
//   written in the same cycle returns the old data. No write mask: the cell is vtm_ram_1r1w_wm
//   with MASKED = 0 and the mask tied high, which also checks the parameters. The layout flow
//   reads this file as it is, with its own view of vtm_ram_1r1w_wm (syn/ram/vtm_ram_1r1w_wm.sv,
//   the platform's 1R1W register-file macro for an array over 4,096 bits).
// Latency: rdata_o holds the read data one cycle after a read and keeps it until the next read.
// Handshakes: none. No reset: the contents are undefined until written.
module vtm_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Write port
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    // Read port
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  vtm_ram_1r1w_wm #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .MASKED(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wmask_i('1),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

endmodule
