// vtm_rd_dma: read DMA of the block (descriptors, H and y tiles).
// Function: accepts vtm_fetch_cmd_t from the job manager and reads it over AXI4 as INCR bursts of
//   full-width beats (at most 16 beats, never across a 4 KB boundary, unaligned start and end
//   read from the aligned beat with the lanes outside the fetch marked invalid). Up to
//   AXI_RD_IDS bursts are in flight, each under its own read ID, freed at RLAST. A register file
//   indexed by RID routes each returning beat (interleaving across IDs allowed): tile beats to
//   tile buffer `engine` with the slot element of lane 0 and the valid lanes, descriptor beats to
//   the job manager. SLVERR/DECERR set the beat's err flag, and each failing tile burst sends one
//   vtm_rd_err_t pulse.
// Latency: command to ARVALID 2 cycles; R beat to tile buffer or job manager 2 cycles.
// Throughput: one AR per cycle and one R beat per cycle.
// Handshakes: jm_rd_fetch valid/ready; AXI AR and R valid/ready (AR and R through skid buffers);
//   rd_jm_desc valid/ready: while the job manager holds it off, R beats stop (RREADY low), none is
//   dropped; rd_tb_valid_o[e] and rd_jm_err_valid_o single-cycle strobes (tile buffers always
//   accept).
module vtm_rd_dma
  import vtm_pkg::*;
  import vtm_rd_pkg::*;
#(
    parameter int unsigned AXI_DW = 128,
    parameter int unsigned NUM_QR = 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // AXI attributes from the register file
    input  logic           [          3:0] regs_rd_arcache_i,
    input  logic           [          2:0] regs_rd_arprot_i,
    // Fetch commands from the job manager
    input  logic                           jm_rd_fetch_valid_i,
    output logic                           jm_rd_fetch_ready_o,
    input  vtm_fetch_cmd_t                 jm_rd_fetch_i,
    // Descriptor beats to the job manager
    output logic                           rd_jm_desc_valid_o,
    input  logic                           rd_jm_desc_ready_i,
    output vtm_desc_beat_t                 rd_jm_desc_beat_o,
    output logic           [   AXI_DW-1:0] rd_jm_desc_data_o,
    // Read error of a tile burst, single-cycle pulse
    output logic                           rd_jm_err_valid_o,
    output vtm_rd_err_t                    rd_jm_err_o,
    // Beats to the tile buffers (valid per engine), always accepted
    output logic           [   NUM_QR-1:0] rd_tb_valid_o,
    output vtm_tb_beat_t                   rd_tb_beat_o,
    output logic           [   AXI_DW-1:0] rd_tb_data_o,
    // AXI4 read address channel
    output logic           [AXI_RID_W-1:0] m_axi_arid_o,
    output logic           [   AXI_AW-1:0] m_axi_araddr_o,
    output logic           [          7:0] m_axi_arlen_o,
    output logic           [          2:0] m_axi_arsize_o,
    output logic           [          1:0] m_axi_arburst_o,
    output logic           [          3:0] m_axi_arcache_o,
    output logic           [          2:0] m_axi_arprot_o,
    output logic                           m_axi_arvalid_o,
    input  logic                           m_axi_arready_i,
    // AXI4 read data channel
    input  logic           [AXI_RID_W-1:0] m_axi_rid_i,
    input  logic           [   AXI_DW-1:0] m_axi_rdata_i,
    input  logic           [          1:0] m_axi_rresp_i,
    input  logic                           m_axi_rlast_i,
    input  logic                           m_axi_rvalid_i,
    output logic                           m_axi_rready_o
);

  if ((AXI_DW != 64) && (AXI_DW != 128)) begin : gen_dw_check
    $error("vtm_rd_dma: AXI_DW must be 64 or 128");
  end
  if ((NUM_QR < 1) || (NUM_QR > QR_LIMIT)) begin : gen_qr_check
    $error("vtm_rd_dma: NUM_QR must be 1..QR_LIMIT");
  end

  logic                          tab_split_id_avail;
  logic          [AXI_RID_W-1:0] tab_split_id;
  logic                          split_tab_alloc;
  vtm_rd_burst_t                 split_tab_burst;

  vtm_rd_split #(
      .AXI_DW(AXI_DW)
  ) u_split (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .jm_rd_fetch_valid_i (jm_rd_fetch_valid_i),
      .jm_rd_fetch_ready_o (jm_rd_fetch_ready_o),
      .jm_rd_fetch_i       (jm_rd_fetch_i),
      .regs_rd_arcache_i   (regs_rd_arcache_i),
      .regs_rd_arprot_i    (regs_rd_arprot_i),
      .tab_split_id_avail_i(tab_split_id_avail),
      .tab_split_id_i      (tab_split_id),
      .split_tab_alloc_o   (split_tab_alloc),
      .split_tab_burst_o   (split_tab_burst),
      .m_axi_arid_o        (m_axi_arid_o),
      .m_axi_araddr_o      (m_axi_araddr_o),
      .m_axi_arlen_o       (m_axi_arlen_o),
      .m_axi_arsize_o      (m_axi_arsize_o),
      .m_axi_arburst_o     (m_axi_arburst_o),
      .m_axi_arcache_o     (m_axi_arcache_o),
      .m_axi_arprot_o      (m_axi_arprot_o),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i)
  );

  vtm_rd_resp #(
      .AXI_DW(AXI_DW),
      .NUM_QR(NUM_QR)
  ) u_resp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .split_tab_alloc_i   (split_tab_alloc),
      .split_tab_burst_i   (split_tab_burst),
      .tab_split_id_avail_o(tab_split_id_avail),
      .tab_split_id_o      (tab_split_id),
      .m_axi_rid_i         (m_axi_rid_i),
      .m_axi_rdata_i       (m_axi_rdata_i),
      .m_axi_rresp_i       (m_axi_rresp_i),
      .m_axi_rlast_i       (m_axi_rlast_i),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (m_axi_rready_o),
      .rd_tb_valid_o       (rd_tb_valid_o),
      .rd_tb_beat_o        (rd_tb_beat_o),
      .rd_tb_data_o        (rd_tb_data_o),
      .rd_jm_desc_valid_o  (rd_jm_desc_valid_o),
      .rd_jm_desc_ready_i  (rd_jm_desc_ready_i),
      .rd_jm_desc_beat_o   (rd_jm_desc_beat_o),
      .rd_jm_desc_data_o   (rd_jm_desc_data_o),
      .rd_jm_err_valid_o   (rd_jm_err_valid_o),
      .rd_jm_err_o         (rd_jm_err_o)
  );

endmodule
