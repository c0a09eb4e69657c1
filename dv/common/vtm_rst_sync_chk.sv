// vtm_rst_sync_chk: assertions for vtm_rst_sync, bound by vtm_rst_sync_bind.sv.
// Function: rst_no is low whenever rst_ni is low, follows rst_ni in test mode, and outside test
//   mode rises only after rst_ni has been high at two clk_i edges.
module vtm_rst_sync_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    input logic rst_no
);

  a_assert_async :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no)
  else $error("%m: rst_no high while rst_ni is low");

  a_bypass :
  assert property (@(posedge clk_i) test_mode_i |-> rst_no == rst_ni)
  else $error("%m: rst_no does not follow rst_ni in test mode");

  a_release_sync :
  assert property (@(posedge clk_i) !test_mode_i && $past(
      !test_mode_i
  ) && $rose(
      rst_no
  ) |-> $past(
      rst_ni, 1
  ) && $past(
      rst_ni, 2
  ))
  else $error("%m: rst_no released before two clock edges with rst_ni high");

endmodule
