// vtm_qr_add: two-operand adder written as a Brent-Kung parallel-prefix carry network (about
//   2 W prefix cells, 2 log2(W) - 1 levels) in place of the Kogge-Stone network (about W log2(W)
//   cells) that an inferred adder gets in the layout flow: the adder of vtm_qr_mrot and
//   vtm_qr_csd with ADD_BK set (the rotation replay's processors).
// Function: s_o = a_i + b_i + cin_i modulo 2^W (two's complement); co_o is the carry out of
//   bit W-1.
// Latency: combinational. Handshakes: none.
module vtm_qr_add #(
    parameter int unsigned W = 24
) (
    input  logic [W-1:0] a_i,
    input  logic [W-1:0] b_i,
    input  logic         cin_i,
    output logic [W-1:0] s_o,
    output logic         co_o
);

  if (W < 2) begin : gen_w_check
    $error("vtm_qr_add: W must be at least 2");
  end

  localparam int unsigned Levels = $clog2(W);

  logic [W-1:0] p;
  logic [W-1:0] g;
  // Group generate and propagate of bits i down to 0 (carry-in folded into bit 0) after the
  // network: gg[i] is the carry into bit i + 1.
  logic [W-1:0] gg;
  logic [W-1:0] pp;

  assign p = a_i ^ b_i;
  assign g = a_i & b_i;

  always_comb begin
    gg    = g;
    pp    = p;
    gg[0] = g[0] | (p[0] & cin_i);
    // Up-sweep: node i (i + 1 a multiple of 2^(l+1)) takes the group of the 2^l bits below it.
    for (int unsigned l = 0; l < Levels; l++) begin
      for (int unsigned i = (2 ** (l + 1)) - 1; i < W; i += 2 ** (l + 1)) begin
        gg[i] = gg[i] | (pp[i] & gg[i-(2**l)]);
        pp[i] = pp[i] & pp[i-(2**l)];
      end
    end
    // Down-sweep: the nodes between fill in from the completed groups below them.
    for (int l = int'(Levels) - 2; l >= 0; l--) begin
      for (int unsigned i = (3 * (2 ** l)) - 1; i < W; i += 2 ** (l + 1)) begin
        gg[i] = gg[i] | (pp[i] & gg[i-(2**l)]);
        pp[i] = pp[i] & pp[i-(2**l)];
      end
    end
  end

  assign s_o  = p ^ {gg[W-2:0], cin_i};
  assign co_o = gg[W-1];

endmodule
