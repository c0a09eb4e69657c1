// tb_rddma_if: the ports of one vtm_rd_dma (unit page "vtm_rd_dma (Read DMA)"), sized for the
// widest configuration (AXI_DW_MAX data bits, QR_LIMIT tile buffers); the testbench top connects
// a narrower unit to the low bits and ties the rest to 0.
// Function: signal bundle driven and sampled by the testbench classes. The classes run in one
//   thread: right after each rising edge they read the values of the cycle that ends at that edge
//   and write the next values with nonblocking assignments.
// Handshakes: fetch command, AXI AR, AXI R and descriptor beats valid/ready; tile beats and
//   error pulses single-cycle strobes.
interface tb_rddma_if (
    input logic clk
);
  import vtm_pkg::*;

  logic                            rst_n;
  logic           [           3:0] arcache_reg;
  logic           [           2:0] arprot_reg;
  // Fetch commands (the job manager's side)
  logic                            cmd_valid;
  logic                            cmd_ready;
  vtm_fetch_cmd_t                  cmd;
  // Descriptor beats
  logic                            desc_valid;
  logic                            desc_ready;
  vtm_desc_beat_t                  desc_beat;
  logic           [AXI_DW_MAX-1:0] desc_data;
  // Read error pulses
  logic                            err_valid;
  vtm_rd_err_t                     err;
  // Tile beats
  logic           [  QR_LIMIT-1:0] tb_valid;
  vtm_tb_beat_t                    tb_beat;
  logic           [AXI_DW_MAX-1:0] tb_data;
  // AXI4 read address channel
  logic           [ AXI_RID_W-1:0] arid;
  logic           [    AXI_AW-1:0] araddr;
  logic           [           7:0] arlen;
  logic           [           2:0] arsize;
  logic           [           1:0] arburst;
  logic           [           3:0] arcache;
  logic           [           2:0] arprot;
  logic                            arvalid;
  logic                            arready;
  // AXI4 read data channel
  logic           [ AXI_RID_W-1:0] rid;
  logic           [AXI_DW_MAX-1:0] rdata;
  logic           [           1:0] rresp;
  logic                            rlast;
  logic                            rvalid;
  logic                            rready;
endinterface
