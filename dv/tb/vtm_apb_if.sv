// vtm_apb_if: APB4 signals of the block's register port, seen from the testbench's requester.
interface vtm_apb_if
  import vtm_pkg::*;
(
    input logic pclk_i,
    input logic presetn_i
);
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata;
  logic [       3:0] pstrb;
  logic [       2:0] pprot;
  logic [APB_DW-1:0] prdata;
  logic              pready;
  logic              pslverr;

  clocking cb @(posedge pclk_i);
    default input #1step output #0;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr;
    input presetn_i;
  endclocking
endinterface
