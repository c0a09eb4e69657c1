// vtm_ram_1r1w_wm: RAM wrapper with one write port with a bit write mask and one read port.
// Function: a write (we_i) changes only the bits of the word at waddr_i whose wmask_i bit is
//   high; the other bits keep their value. MASKED = 0 (the body of vtm_ram_1r1w, which ties the
//   mask high) writes the whole word and leaves wmask_i unread. Write and read in one cycle
//   allowed; a read of the address written in the same cycle returns the old data. Behavioural
//   model; the layout flow replaces it with the platform's 1R1W register-file macro, whose write
//   mask is per bit.
// Latency: rdata_o holds the read data one cycle after a read and keeps it until the next read.
// Handshakes: none. No reset: the contents are undefined until written.
module vtm_ram_1r1w_wm #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    parameter  bit          MASKED = 1'b1,
    localparam int          AddrW  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Write port
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    // Not read with MASKED = 0 (vtm_ram_1r1w ties it high).
    // verilator lint_off UNUSEDSIGNAL
    input  logic [WIDTH-1:0] wmask_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [WIDTH-1:0] wdata_i,
    // Read port
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_ram_1r1w_wm: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : gen_depth_check
    $error("vtm_ram_1r1w_wm: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  if (MASKED) begin : gen_masked
    // Per bit: a masked-out bit keeps its value.
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end
  end else begin : gen_unmasked
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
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
