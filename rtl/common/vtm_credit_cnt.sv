// vtm_credit_cnt: credit counter.
// Function: holds 0..MAX credits, INIT after reset. take_i consumes one credit and must only be
//   raised while avail_o is high; give_i returns one. Both in one cycle leave the count unchanged.
//   A give that would exceed MAX, or a take at zero, is a protocol error (caught by the bound
//   checker); the count saturates instead of wrapping.
// Latency: avail_o and count_o are registered and show a take or give one cycle later.
// Reset: the count resets to INIT.
module vtm_credit_cnt #(
    parameter int unsigned MAX  = 4,
    parameter int unsigned INIT = MAX
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Credit interface
    input  logic                     take_i,
    input  logic                     give_i,
    output logic                     avail_o,
    output logic [$clog2(MAX+1)-1:0] count_o
);

  localparam int CountW = $clog2(MAX + 1);
  localparam logic [CountW-1:0] CountMax = CountW'(MAX);
  localparam logic [CountW-1:0] CountInit = CountW'(INIT);
  localparam logic [CountW-1:0] CountOne = 1;

  if (MAX < 1) begin : gen_max_check
    $error("vtm_credit_cnt: MAX must be at least 1");
  end
  if (INIT > MAX) begin : gen_init_check
    $error("vtm_credit_cnt: INIT must not exceed MAX");
  end

  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              avail_q;
  logic              avail_d;

  always_comb begin
    count_d = count_q;
    if (take_i && !give_i && (count_q != '0)) begin
      count_d = count_q - CountOne;
    end else if (give_i && !take_i && (count_q != CountMax)) begin
      count_d = count_q + CountOne;
    end
    avail_d = (count_d != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= CountInit;
      avail_q <= (CountInit != '0);
    end else begin
      count_q <= count_d;
      avail_q <= avail_d;
    end
  end

  assign avail_o = avail_q;
  assign count_o = count_q;

endmodule
