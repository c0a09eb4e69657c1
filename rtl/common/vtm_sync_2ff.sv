// vtm_sync_2ff: two-flop synchroniser.
// Function: brings d_i, asynchronous to clk_i, into the clk_i domain through two flops. Each bit
//   is synchronised on its own: a multi-bit d_i must be Gray coded or held stable by a handshake.
// Latency: two clk_i cycles (plus up to one for the asynchronous sampling).
// Handshakes: none.
// Reset: both flops reset to RESET_VALUE (active-low asynchronous rst_ni of the clk_i domain).
// The layout flow may replace this wrapper with the platform's synchroniser cell.
module vtm_sync_2ff #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Asynchronous input, synchronised output
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_sync_2ff: WIDTH must be at least 1");
  end

  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

endmodule
