// vtm_ram_1p_chk: assertions for vtm_ram_1p, bound by vtm_ram_1p_bind.sv.
// Function: an access has a known write enable and an address inside 0..DEPTH-1. The RAM has no
//   reset, so the checks apply from the first cycle where req_i is known high.
module vtm_ram_1p_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk_i,
    input logic             req_i,
    input logic             we_i,
    input logic [AddrW-1:0] addr_i,
    input logic [WIDTH-1:0] wdata_i
);

  a_ctrl_known :
  assert property (@(posedge clk_i) req_i === 1'b1 |-> !$isunknown({we_i, addr_i}))
  else $error("%m: access with X write enable or address");

  a_addr_range :
  assert property (@(posedge clk_i) req_i === 1'b1 |-> addr_i < DEPTH)
  else $error("%m: address %0d outside the RAM", addr_i);

  a_wdata_known :
  assert property (@(posedge clk_i) req_i === 1'b1 && we_i === 1'b1 |-> !$isunknown(wdata_i))
  else $error("%m: write of X data");

endmodule
