// tb_wrdma_if: the ports of vtm_wr_dma as the unit testbench sees them. The AXI data and strobe
// signals are sized for the widest bus (128 bits); a 64-bit build uses the low half and the
// testbench top ties the rest to zero. The testbench drives its signals after the falling clock
// edge and samples everything shortly before the rising edge (see wrdma_env), so no clocking
// block is used.
interface tb_wrdma_if
  import vtm_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  // AXI_ATTR and kill mask (levels)
  logic            [          3:0] attr_awcache;
  logic            [          2:0] attr_awprot;
  vtm_ctx_mask_t                   kill_mask;
  // Vectors from the output reorder
  logic                            rob_valid;
  logic                            rob_ready;
  vtm_wr_vec_t                     rob_vec;
  // Status write-back requests
  logic                            st_valid;
  logic                            st_ready;
  vtm_status_wr_t                  st;
  // Pulses to the job manager
  logic                            ret_valid;
  vtm_retire_t                     ret;
  logic                            ack_valid;
  vtm_status_ack_t                 ack;
  // AXI4 write channels
  logic            [AXI_WID_W-1:0] awid;
  logic            [   AXI_AW-1:0] awaddr;
  logic            [          7:0] awlen;
  logic            [          2:0] awsize;
  logic            [          1:0] awburst;
  logic            [          3:0] awcache;
  logic            [          2:0] awprot;
  logic                            awvalid;
  logic                            awready;
  logic            [        127:0] wdata;
  logic            [         15:0] wstrb;
  logic                            wlast;
  logic                            wvalid;
  logic                            wready;
  logic            [AXI_WID_W-1:0] bid;
  logic            [          1:0] bresp;
  logic                            bvalid;
  logic                            bready;
endinterface
