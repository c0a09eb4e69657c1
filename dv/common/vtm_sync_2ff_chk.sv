// vtm_sync_2ff_chk: assertions for vtm_sync_2ff, bound by vtm_sync_2ff_bind.sv.
// Function: q_o shows RESET_VALUE for the first two cycles after reset and d_i as sampled two
//   clk_i edges earlier after that.
module vtm_sync_2ff_chk #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] d_i,
    input logic [WIDTH-1:0] q_o
);

  logic [1:0] cycles_q;  // clk_i edges since reset, saturating at 2

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= 2'd0;
    end else if (cycles_q != 2'd2) begin
      cycles_q <= cycles_q + 2'd1;
    end
  end

  a_reset_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cycles_q != 2'd2 |-> q_o == RESET_VALUE)
  else $error("%m: q_o %0h during the first two cycles after reset", q_o);

  a_two_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cycles_q == 2'd2 |-> q_o == $past(d_i, 2))
  else $error("%m: q_o %0h, d_i two edges earlier %0h", q_o, $past(d_i, 2));

endmodule
