// vtm_hs_chk: generic valid/ready handshake checker, bound by the unit checker files.
// Function: concurrent assertions on one valid/ready interface, checked on clk_i while rst_ni is
//   high: a valid that is not accepted stays high, its data stays stable, and valid is never X.
module vtm_hs_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [WIDTH-1:0] data_i
);

  a_valid_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> valid_i)
  else $error("%m: valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_i |=> $stable(data_i))
  else $error("%m: data changed while valid and not ready");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i))
  else $error("%m: valid is X out of reset");

endmodule
