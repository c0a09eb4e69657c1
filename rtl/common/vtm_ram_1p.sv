// vtm_ram_1p: single-port synchronous RAM wrapper.
// Function: one access per cycle when req_i is high: a write (we_i) or a read. No write mask.
//   Behavioural model; the layout flow replaces it with the platform's single-port macro.
// Latency: rdata_o holds the read data one cycle after a read; it holds its value otherwise
//   (also after a write).
// Handshakes: none. No reset: the contents are undefined until written.
module vtm_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Access port
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : gen_depth_check
    $error("vtm_ram_1p: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
