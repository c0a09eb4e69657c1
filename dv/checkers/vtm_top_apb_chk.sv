// vtm_top_apb_chk: APB4 rules at the block's register port, bound into vtm_top.
// Function: concurrent assertions on pclk_i while presetn_i is high:
//   - requester (testbench): PENABLE only with PSEL; the access phase follows the setup phase;
//     address, direction, write data and strobes stable from setup until PREADY;
//   - subordinate (block): PREADY known in the access phase, PRDATA and PSLVERR known when
//     PREADY ends a transfer, PREADY within MAX_WAIT access cycles;
//   - a transfer that ends with PSLVERR on a read returns PRDATA 0 (register chapter).
module vtm_top_apb_chk
  import vtm_pkg::*;
#(
    parameter int unsigned MAX_WAIT = 64
) (
    input logic              pclk_i,
    input logic              presetn_i,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input logic [APB_AW-1:0] paddr_i,
    input logic [APB_DW-1:0] pwdata_i,
    input logic [       3:0] pstrb_i,
    input logic [       2:0] pprot_i,
    input logic [APB_DW-1:0] prdata_o,
    input logic              pready_o,
    input logic              pslverr_o
);

  logic       access;
  logic       setup;
  logic [7:0] wait_q;

  assign setup  = psel_i & ~penable_i;
  assign access = psel_i & penable_i;

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) wait_q <= '0;
    else if (access && !pready_o) wait_q <= wait_q + 8'd1;
    else wait_q <= '0;
  end

  a_penable_sel :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) penable_i |-> psel_i)
  else $error("%m: PENABLE without PSEL");

  a_setup_access :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) setup |=> access)
  else $error("%m: setup phase not followed by the access phase");

  a_stable :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) psel_i && !(access && pready_o) |=>
      $stable(
      {paddr_i, pwrite_i, pwdata_i, pstrb_i, pprot_i}
  ))
  else $error("%m: APB address or control changed during a transfer");

  a_hold_sel :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) access && !pready_o |=> access)
  else $error("%m: transfer abandoned before PREADY");

  a_pready_known :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) access |-> !$isunknown(pready_o))
  else $error("%m: PREADY unknown in the access phase");

  a_resp_known :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) access && pready_o |-> !$isunknown(
      {prdata_o, pslverr_o}
  ))
  else $error("%m: PRDATA or PSLVERR unknown when PREADY ends the transfer");

  a_err_data :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) access && pready_o && pslverr_o &&
      !pwrite_i |-> prdata_o == '0)
  else $error("%m: read with PSLVERR returns PRDATA 0x%08h", prdata_o);

  a_wait :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) wait_q < 8'(MAX_WAIT))
  else $error("%m: no PREADY after %0d access cycles", MAX_WAIT);

endmodule
