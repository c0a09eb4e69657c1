// vtm_ram_1r1w_wm_chk: assertions for vtm_ram_1r1w_wm, bound by vtm_ram_1r1w_wm_bind.sv.
// Function: a write or read has a known address inside 0..DEPTH-1; a write has a known mask
//   and known data in every bit it writes. The RAM has no reset, so
//   the checks apply from the first cycle where the enable is known high.
module vtm_ram_1r1w_wm_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk_i,
    input logic             we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [WIDTH-1:0] wmask_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic             re_i,
    input logic [AddrW-1:0] raddr_i
);

  a_waddr_range :
  assert property (@(posedge clk_i) we_i === 1'b1 |-> !$isunknown(waddr_i) && waddr_i < DEPTH)
  else $error("%m: write address %0d outside the RAM", waddr_i);

  a_raddr_range :
  assert property (@(posedge clk_i) re_i === 1'b1 |-> !$isunknown(raddr_i) && raddr_i < DEPTH)
  else $error("%m: read address %0d outside the RAM", raddr_i);

  a_wmask_known :
  assert property (@(posedge clk_i) we_i === 1'b1 |-> !$isunknown(wmask_i))
  else $error("%m: write with an unknown mask");

  a_wdata_known :
  assert property (@(posedge clk_i) we_i === 1'b1 |-> !$isunknown(wdata_i & wmask_i))
  else $error("%m: write of X data in a bit of the mask");

endmodule
