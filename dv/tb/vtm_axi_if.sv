// vtm_axi_if: AXI4 signals of the block's manager port, seen from the testbench's memory.
// The clocking block samples the block's outputs one step before the core clock edge and drives
// the memory's outputs right after it.
interface vtm_axi_if
  import vtm_pkg::*;
#(
    parameter int unsigned AXI_DW = 128
) (
    input logic            clk_i,
    input logic            rst_ni,
    input longint unsigned cycle_i
);
  // Write address channel
  logic [AXI_WID_W-1:0] awid;
  logic [   AXI_AW-1:0] awaddr;
  logic [          7:0] awlen;
  logic [          2:0] awsize;
  logic [          1:0] awburst;
  logic [          3:0] awcache;
  logic [          2:0] awprot;
  logic                 awvalid;
  logic                 awready;
  // Write data channel
  logic [   AXI_DW-1:0] wdata;
  logic [ AXI_DW/8-1:0] wstrb;
  logic                 wlast;
  logic                 wvalid;
  logic                 wready;
  // Write response channel
  logic [AXI_WID_W-1:0] bid;
  logic [          1:0] bresp;
  logic                 bvalid;
  logic                 bready;
  // Read address channel
  logic [AXI_RID_W-1:0] arid;
  logic [   AXI_AW-1:0] araddr;
  logic [          7:0] arlen;
  logic [          2:0] arsize;
  logic [          1:0] arburst;
  logic [          3:0] arcache;
  logic [          2:0] arprot;
  logic                 arvalid;
  logic                 arready;
  // Read data channel
  logic [AXI_RID_W-1:0] rid;
  logic [   AXI_DW-1:0] rdata;
  logic [          1:0] rresp;
  logic                 rlast;
  logic                 rvalid;
  logic                 rready;

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    input awid, awaddr, awlen, awsize, awburst, awcache, awprot, awvalid;
    input wdata, wstrb, wlast, wvalid;
    input bready;
    input arid, araddr, arlen, arsize, arburst, arcache, arprot, arvalid;
    input rready;
    input rst_ni;
    input cycle_i;
    output awready, wready, bid, bresp, bvalid, arready, rid, rdata, rresp, rlast, rvalid;
  endclocking

  // Monitor view: every signal sampled.
  clocking mon_cb @(posedge clk_i);
    default input #1step;
    input awid, awaddr, awlen, awsize, awburst, awcache, awprot, awvalid, awready;
    input wdata, wstrb, wlast, wvalid, wready;
    input bid, bresp, bvalid, bready;
    input arid, araddr, arlen, arsize, arburst, arcache, arprot, arvalid, arready;
    input rid, rdata, rresp, rlast, rvalid, rready;
    input rst_ni;
    input cycle_i;
  endclocking
endinterface
