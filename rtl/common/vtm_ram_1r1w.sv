// vtm_ram_1r1w: RAM wrapper with one write port and one read port on the same clock.
// Function: write when we_i, read when re_i, both in one cycle allowed; a read of the address
//   written in the same cycle returns the old data. No write mask. Behavioural model; the layout
//   flow replaces it with the platform's 1R1W register-file macro.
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

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_ram_1r1w: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : gen_depth_check
    $error("vtm_ram_1r1w: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // Non-blocking update: a read in the cycle of a write to the same address sees the old data.
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
