// vtm_credit_cnt_chk: assertions for vtm_credit_cnt, bound by vtm_credit_cnt_bind.sv.
// Function: the count stays within 0..MAX and follows takes and gives, avail_o matches it, a take
//   comes only with avail_o and a give never pushes the count above MAX.
// The properties of one expression are the ones that dv/formal/vtm_credit_cnt_fv.sv proves.
module vtm_credit_cnt_chk #(
    parameter int unsigned MAX  = 4,
    parameter int unsigned INIT = MAX
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     take_i,
    input logic                     give_i,
    input logic                     avail_o,
    input logic [$clog2(MAX+1)-1:0] count_o
);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= MAX)
  else $error("%m: count_o %0d above MAX", count_o);

  a_avail_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail_o == (count_o != 0))
  else $error("%m: avail_o does not match count_o %0d", count_o);

  a_take_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> avail_o)
  else $error("%m: take without a credit");

  a_give_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) give_i && !take_i |-> count_o != MAX)
  else $error("%m: give with all credits home");

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> count_o == $past(
      count_o
  ) - $past(
      take_i
  ) + $past(
      give_i
  ))
  else $error("%m: count_o does not follow takes and gives");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({take_i, give_i, count_o}))
  else $error("%m: take, give or count is X out of reset");

endmodule
