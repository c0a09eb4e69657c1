// vtm_top: Vantage-MIMO receive block, parameterised top level.
// Function: APB4 register access through the one clock-domain crossing, descriptor rings in the
//   job manager, AXI4 read DMA into per-engine tile buffers, NUM_QR CORDIC QR engines each with
//   its rotation replay (groups of more than Y_PER_TILE subcarriers per H), the R/z
//   distributor, NUM_LANES soft-output K-Best lanes, the output reorder buffer, the AXI4 write
//   DMA that writes LLRs and descriptor status back, and the debug unit (counters, trace,
//   capture) that observes the interconnect. Each QR engine with its replay, and each lane,
//   runs on a coarsely gated clock (vtm_cg_ctrl): on while the unit holds or is offered work,
//   for a hang-over after it, and always with CTRL.CG_DIS or test_mode_i.
// Latency: a single-vector job takes the sum of the unit latencies (doc/performance.rst).
// Handshakes: APB4 subordinate on pclk_i; AXI4 manager on clk_i; level interrupts, registered,
//   in the clk_i domain.
// Resets: rst_ni and presetn_i are asynchronous; each is synchronised to its own clock by
//   vtm_rst_sync (bypassed in test mode).
module vtm_top
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
#(
    parameter int unsigned NUM_QR        = 2,
    parameter int unsigned NUM_LANES     = 4,
    parameter int unsigned K_MAX         = 16,
    parameter vtm_mod_e    MOD_MAX       = MOD_QAM256,
    parameter int unsigned NUM_RINGS     = 8,
    parameter int unsigned AXI_DW        = 128,
    parameter int unsigned TRACE_DEPTH   = 2048,
    parameter int unsigned REORDER_DEPTH = 64,
    parameter int unsigned LANE_DEPTH    = 2,
    parameter int unsigned SLOTS         = 8,
    parameter int unsigned REC_DEPTH     = 8
) (
    // Core clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // APB clock and reset
    input  logic                 pclk_i,
    input  logic                 presetn_i,
    // DFT
    input  logic                 test_mode_i,
    // APB4 subordinate (pclk_i domain)
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [   APB_AW-1:0] paddr_i,
    input  logic [   APB_DW-1:0] pwdata_i,
    input  logic [          3:0] pstrb_i,
    input  logic [          2:0] pprot_i,
    output logic [   APB_DW-1:0] prdata_o,
    output logic                 pready_o,
    output logic                 pslverr_o,
    // AXI4 manager: write address channel
    output logic [AXI_WID_W-1:0] m_axi_awid_o,
    output logic [   AXI_AW-1:0] m_axi_awaddr_o,
    output logic [          7:0] m_axi_awlen_o,
    output logic [          2:0] m_axi_awsize_o,
    output logic [          1:0] m_axi_awburst_o,
    output logic [          3:0] m_axi_awcache_o,
    output logic [          2:0] m_axi_awprot_o,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    // AXI4 manager: write data channel
    output logic [   AXI_DW-1:0] m_axi_wdata_o,
    output logic [ AXI_DW/8-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    // AXI4 manager: write response channel
    input  logic [AXI_WID_W-1:0] m_axi_bid_i,
    input  logic [          1:0] m_axi_bresp_i,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    // AXI4 manager: read address channel
    output logic [AXI_RID_W-1:0] m_axi_arid_o,
    output logic [   AXI_AW-1:0] m_axi_araddr_o,
    output logic [          7:0] m_axi_arlen_o,
    output logic [          2:0] m_axi_arsize_o,
    output logic [          1:0] m_axi_arburst_o,
    output logic [          3:0] m_axi_arcache_o,
    output logic [          2:0] m_axi_arprot_o,
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    // AXI4 manager: read data channel
    input  logic [AXI_RID_W-1:0] m_axi_rid_i,
    input  logic [   AXI_DW-1:0] m_axi_rdata_i,
    input  logic [          1:0] m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,
    // Level interrupts (clk_i domain)
    output logic                 irq_done_o,
    output logic                 irq_error_o,
    output logic                 irq_cnt_ovf_o,
    output logic                 irq_trace_full_o
);

  // ---------------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------------
  if (NUM_QR < 1 || NUM_QR > QR_LIMIT) begin : gen_qr_check
    $error("vtm_top: NUM_QR must be 1..%0d", QR_LIMIT);
  end
  if (NUM_LANES < 1 || NUM_LANES > LANES_LIMIT) begin : gen_lane_check
    $error("vtm_top: NUM_LANES must be 1..%0d", LANES_LIMIT);
  end
  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_ring_check
    $error("vtm_top: NUM_RINGS must be 1..%0d", RINGS_LIMIT);
  end
  if (AXI_DW != 64 && AXI_DW != 128) begin : gen_dw_check
    $error("vtm_top: AXI_DW must be 64 or 128");
  end
  if (K_MAX < 1 || K_MAX > K_LIMIT) begin : gen_k_check
    $error("vtm_top: K_MAX must be 1..%0d", K_LIMIT);
  end
  if (SLOTS < 2 || SLOTS > TB_SLOTS_MAX) begin : gen_slots_check
    $error("vtm_top: SLOTS must be 2..%0d", TB_SLOTS_MAX);
  end
  if (REC_DEPTH < 2 || REC_DEPTH > REC_DEPTH_MAX || (REC_DEPTH & (REC_DEPTH - 1)) != 0)
  begin : gen_rec_check
    $error("vtm_top: REC_DEPTH must be a power of two, 2..%0d", REC_DEPTH_MAX);
  end

  // Tile-order entries: every tile between its dispatch and its last vector at the distributor,
  // that is the tile slots plus the tiles past their slot inside an engine (QR admission limit)
  // and its replay, per engine.
  localparam int unsigned OrderDepth = NUM_QR * (SLOTS + 8);
  // Clock gating: hang-over cycles after a unit's last work, and the width of its item counts
  // (tiles of an engine's tile buffer, engine and replay: at most the tile-order entries; vectors
  // of a lane: at most its input FIFO and pipeline, far below 255).
  localparam int unsigned CgHang = 8;
  localparam int unsigned CgEngOccW = $clog2(OrderDepth + 1);
  localparam int unsigned CgLaneOccW = 8;

  // ---------------------------------------------------------------------------------------------
  // Reset synchronisers, one per clock domain.
  // ---------------------------------------------------------------------------------------------
  logic core_rst_n;
  logic apb_rst_n;

  vtm_rst_sync u_core_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (core_rst_n)
  );

  vtm_rst_sync u_apb_rst_sync (
      .clk_i      (pclk_i),
      .rst_ni     (presetn_i),
      .test_mode_i(test_mode_i),
      .rst_no     (apb_rst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Interconnect.
  // ---------------------------------------------------------------------------------------------
  // APB crossing <-> register file
  logic                                                       cdc_regs_req_valid;
  vtm_reg_req_t                                               cdc_regs_req;
  vtm_reg_rsp_t                                               regs_cdc_rsp;
  // Register file <-> job manager
  vtm_ring_cfg_t               [NUM_RINGS-1:0]                regs_jm_ring_cfg;
  vtm_ring_cmd_t               [NUM_RINGS-1:0]                regs_jm_ring_cmd;
  logic                                                       regs_jm_llr_inv;
  logic                                                       regs_cg_dis;
  vtm_ring_stat_t              [NUM_RINGS-1:0]                jm_regs_ring_stat;
  vtm_ring_evt_t               [NUM_RINGS-1:0]                jm_regs_ring_evt;
  logic                        [          3:0]                regs_axi_arcache;
  logic                        [          2:0]                regs_axi_arprot;
  logic                        [          3:0]                regs_axi_awcache;
  logic                        [          2:0]                regs_axi_awprot;
  // Job manager <-> read DMA
  logic                                                       jm_rd_fetch_valid;
  logic                                                       jm_rd_fetch_ready;
  vtm_fetch_cmd_t                                             jm_rd_fetch;
  logic                                                       rd_jm_desc_valid;
  logic                                                       rd_jm_desc_ready;
  vtm_desc_beat_t                                             rd_jm_desc_beat;
  logic                        [   AXI_DW-1:0]                rd_jm_desc_data;
  logic                                                       rd_jm_err_valid;
  vtm_rd_err_t                                                rd_jm_err;
  // Job manager <-> tile buffers
  logic                        [   NUM_QR-1:0]                jm_tb_cmd_valid;
  logic                        [   NUM_QR-1:0]                jm_tb_cmd_ready;
  vtm_tile_cmd_t                                              jm_tb_cmd;
  logic                        [   NUM_QR-1:0]                tb_jm_slot_free;
  logic                        [   NUM_QR-1:0][TB_SLOT_W-1:0] tb_jm_slot_free_slot;
  // Read DMA -> tile buffers
  logic                        [   NUM_QR-1:0]                rd_tb_valid;
  vtm_tb_beat_t                                               rd_tb_beat;
  logic                        [   AXI_DW-1:0]                rd_tb_data;
  // Tile buffers -> QR engines
  logic                        [   NUM_QR-1:0]                tb_qr_valid;
  logic                        [   NUM_QR-1:0]                tb_qr_ready;
  vtm_qr_in_t                  [   NUM_QR-1:0]                tb_qr_data;
  // QR engines -> distributor
  logic                        [   NUM_QR-1:0]                qr_dist_valid;
  logic                        [   NUM_QR-1:0]                qr_dist_ready;
  vtm_qr_vec_t                 [   NUM_QR-1:0]                qr_dist_data;
  // QR engines -> rotation replays: direction records with their tile headers
  logic                        [   NUM_QR-1:0]                qr_rep_valid;
  logic                        [   NUM_QR-1:0]                qr_rep_ready;
  vtm_qr_pkg::vtm_dirrec_t     [   NUM_QR-1:0]                qr_rep_rec;
  vtm_tile_hdr_t               [   NUM_QR-1:0]                qr_rep_hdr;
  // Tile buffers -> rotation replays: y vectors of TILE_Y tiles
  logic                        [   NUM_QR-1:0]                tb_rep_valid;
  logic                        [   NUM_QR-1:0]                tb_rep_ready;
  vtm_rep_in_t                 [   NUM_QR-1:0]                tb_rep_data;
  // Rotation replays -> distributor
  logic                        [   NUM_QR-1:0]                rep_dist_valid;
  logic                        [   NUM_QR-1:0]                rep_dist_ready;
  vtm_rep_vec_t                [   NUM_QR-1:0]                rep_dist_data;
  // Job manager <-> distributor: tile order, record entry free reports
  logic                                                       jm_dist_order_valid;
  logic                                                       jm_dist_order_ready;
  vtm_dist_order_t                                            jm_dist_order;
  logic                                                       dist_jm_rec_free_valid;
  vtm_rec_free_t                                              dist_jm_rec_free;
  // Distributor <-> lanes
  logic                        [NUM_LANES-1:0]                dist_lane_valid;
  vtm_lane_in_t                                               dist_lane_data;
  logic                        [NUM_LANES-1:0]                lane_dist_credit;
  // Lanes -> output reorder
  logic                        [NUM_LANES-1:0]                lane_rob_valid;
  logic                        [NUM_LANES-1:0]                lane_rob_ready;
  vtm_lane_out_t               [NUM_LANES-1:0]                lane_rob_data;
  logic                                                       rob_dist_free;
  // Output reorder -> write DMA
  logic                                                       rob_wr_valid;
  logic                                                       rob_wr_ready;
  vtm_wr_vec_t                                                rob_wr_vec;
  // Write DMA <-> job manager
  logic                                                       wr_jm_retire_valid;
  vtm_retire_t                                                wr_jm_retire;
  logic                                                       jm_wr_status_valid;
  logic                                                       jm_wr_status_ready;
  vtm_status_wr_t                                             jm_wr_status;
  logic                                                       wr_jm_status_ack_valid;
  vtm_status_ack_t                                            wr_jm_status_ack;
  // Kill mask
  vtm_ctx_mask_t                                              jm_kill_mask;
  // Debug unit: register answers, interrupt events and the status it observes
  vtm_reg_rsp_t                                               dbg_regs_rsp;
  logic                                                       dbg_regs_cnt_ovf;
  logic                                                       dbg_regs_trace_full;
  vtm_jm_pkg::vtm_jm_dbg_evt_t [NUM_RINGS-1:0]                jm_dbg_evt;
  vtm_ring_state_e             [NUM_RINGS-1:0]                jm_ring_state;
  logic                                                       dist_dbg_no_credit;
  logic                                                       dist_dbg_no_slot;
  vtm_llr_pkg::vtm_llr_surv_t  [NUM_LANES-1:0]                lane_cap_surv;
  logic                        [NUM_LANES-1:0]                lane_dbg_starved;
  logic                        [NUM_LANES-1:0]                lane_dbg_dp_hold;
  vtm_dbg_pkg::vtm_dbg_evt_t                                  dbg_evt;
  vtm_tile_hdr_t               [   NUM_QR-1:0]                qr_dist_hdr;
  vtm_tile_hdr_t               [   NUM_QR-1:0]                rep_dist_hdr;
  logic                        [NUM_RINGS-1:0]                jm_dbg_throttled;
  // Clock gating: gated clocks and the cycles they are off
  logic                        [   NUM_QR-1:0]                eng_clk;
  logic                        [   NUM_QR-1:0]                eng_gated;
  logic                        [NUM_LANES-1:0]                lane_clk;
  logic                        [NUM_LANES-1:0]                lane_gated;

  // ---------------------------------------------------------------------------------------------
  // Register access.
  // ---------------------------------------------------------------------------------------------
  vtm_apb_cdc u_apb_cdc (
      .pclk_i              (pclk_i),
      .presetn_i           (apb_rst_n),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .clk_i               (clk_i),
      .rst_ni              (core_rst_n),
      .cdc_regs_req_valid_o(cdc_regs_req_valid),
      .cdc_regs_req_o      (cdc_regs_req),
      .regs_cdc_rsp_i      (regs_cdc_rsp)
  );

  vtm_regs #(
      .NUM_QR       (NUM_QR),
      .NUM_LANES    (NUM_LANES),
      .K_MAX        (K_MAX),
      .MOD_MAX      (MOD_MAX),
      .NUM_RINGS    (NUM_RINGS),
      .AXI_DW       (AXI_DW),
      .TRACE_DEPTH  (TRACE_DEPTH),
      .REORDER_DEPTH(REORDER_DEPTH)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (core_rst_n),
      .cdc_regs_req_valid_i (cdc_regs_req_valid),
      .cdc_regs_req_i       (cdc_regs_req),
      .regs_cdc_rsp_o       (regs_cdc_rsp),
      .dbg_regs_rsp_i       (dbg_regs_rsp),
      .regs_jm_ring_cfg_o   (regs_jm_ring_cfg),
      .regs_jm_ring_cmd_o   (regs_jm_ring_cmd),
      .regs_jm_llr_inv_o    (regs_jm_llr_inv),
      .regs_cg_dis_o        (regs_cg_dis),
      .jm_regs_ring_stat_i  (jm_regs_ring_stat),
      .jm_regs_ring_evt_i   (jm_regs_ring_evt),
      .dbg_regs_cnt_ovf_i   (dbg_regs_cnt_ovf),
      .dbg_regs_trace_full_i(dbg_regs_trace_full),
      .regs_axi_arcache_o   (regs_axi_arcache),
      .regs_axi_arprot_o    (regs_axi_arprot),
      .regs_axi_awcache_o   (regs_axi_awcache),
      .regs_axi_awprot_o    (regs_axi_awprot),
      .irq_done_o           (irq_done_o),
      .irq_error_o          (irq_error_o),
      .irq_cnt_ovf_o        (irq_cnt_ovf_o),
      .irq_trace_full_o     (irq_trace_full_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Job manager.
  // ---------------------------------------------------------------------------------------------
  vtm_job_mgr #(
      .NUM_RINGS  (NUM_RINGS),
      .NUM_QR     (NUM_QR),
      .K_MAX      (K_MAX),
      .MOD_MAX    (MOD_MAX),
      .AXI_DW     (AXI_DW),
      .SLOTS      (SLOTS),
      .REC_DEPTH  (REC_DEPTH),
      .ORDER_DEPTH(OrderDepth)
  ) u_job_mgr (
      .clk_i                   (clk_i),
      .rst_ni                  (core_rst_n),
      .regs_jm_ring_cfg_i      (regs_jm_ring_cfg),
      .regs_jm_ring_cmd_i      (regs_jm_ring_cmd),
      .regs_jm_llr_inv_i       (regs_jm_llr_inv),
      .jm_regs_ring_stat_o     (jm_regs_ring_stat),
      .jm_regs_ring_evt_o      (jm_regs_ring_evt),
      .jm_rd_fetch_valid_o     (jm_rd_fetch_valid),
      .jm_rd_fetch_ready_i     (jm_rd_fetch_ready),
      .jm_rd_fetch_o           (jm_rd_fetch),
      .rd_jm_desc_valid_i      (rd_jm_desc_valid),
      .rd_jm_desc_beat_i       (rd_jm_desc_beat),
      .rd_jm_desc_data_i       (rd_jm_desc_data),
      .rd_jm_err_valid_i       (rd_jm_err_valid),
      .rd_jm_err_i             (rd_jm_err),
      .jm_tb_cmd_valid_o       (jm_tb_cmd_valid),
      .jm_tb_cmd_ready_i       (jm_tb_cmd_ready),
      .jm_tb_cmd_o             (jm_tb_cmd),
      .tb_jm_slot_free_i       (tb_jm_slot_free),
      .tb_jm_slot_free_slot_i  (tb_jm_slot_free_slot),
      .jm_dist_order_valid_o   (jm_dist_order_valid),
      .jm_dist_order_ready_i   (jm_dist_order_ready),
      .jm_dist_order_o         (jm_dist_order),
      .dist_jm_rec_free_valid_i(dist_jm_rec_free_valid),
      .dist_jm_rec_free_i      (dist_jm_rec_free),
      .wr_jm_retire_valid_i    (wr_jm_retire_valid),
      .wr_jm_retire_i          (wr_jm_retire),
      .jm_wr_status_valid_o    (jm_wr_status_valid),
      .jm_wr_status_ready_i    (jm_wr_status_ready),
      .jm_wr_status_o          (jm_wr_status),
      .wr_jm_status_ack_valid_i(wr_jm_status_ack_valid),
      .wr_jm_status_ack_i      (wr_jm_status_ack),
      .jm_kill_mask_o          (jm_kill_mask),
      .jm_dbg_evt_o            (jm_dbg_evt),
      .jm_dbg_throttled_o      (jm_dbg_throttled)
  );

  // ---------------------------------------------------------------------------------------------
  // Read path.
  // ---------------------------------------------------------------------------------------------
  vtm_rd_dma #(
      .AXI_DW(AXI_DW),
      .NUM_QR(NUM_QR)
  ) u_rd_dma (
      .clk_i              (clk_i),
      .rst_ni             (core_rst_n),
      .regs_rd_arcache_i  (regs_axi_arcache),
      .regs_rd_arprot_i   (regs_axi_arprot),
      .jm_rd_fetch_valid_i(jm_rd_fetch_valid),
      .jm_rd_fetch_ready_o(jm_rd_fetch_ready),
      .jm_rd_fetch_i      (jm_rd_fetch),
      .rd_jm_desc_valid_o (rd_jm_desc_valid),
      .rd_jm_desc_ready_i (rd_jm_desc_ready),
      .rd_jm_desc_beat_o  (rd_jm_desc_beat),
      .rd_jm_desc_data_o  (rd_jm_desc_data),
      .rd_jm_err_valid_o  (rd_jm_err_valid),
      .rd_jm_err_o        (rd_jm_err),
      .rd_tb_valid_o      (rd_tb_valid),
      .rd_tb_beat_o       (rd_tb_beat),
      .rd_tb_data_o       (rd_tb_data),
      .m_axi_arid_o       (m_axi_arid_o),
      .m_axi_araddr_o     (m_axi_araddr_o),
      .m_axi_arlen_o      (m_axi_arlen_o),
      .m_axi_arsize_o     (m_axi_arsize_o),
      .m_axi_arburst_o    (m_axi_arburst_o),
      .m_axi_arcache_o    (m_axi_arcache_o),
      .m_axi_arprot_o     (m_axi_arprot_o),
      .m_axi_arvalid_o    (m_axi_arvalid_o),
      .m_axi_arready_i    (m_axi_arready_i),
      .m_axi_rid_i        (m_axi_rid_i),
      .m_axi_rdata_i      (m_axi_rdata_i),
      .m_axi_rresp_i      (m_axi_rresp_i),
      .m_axi_rlast_i      (m_axi_rlast_i),
      .m_axi_rvalid_i     (m_axi_rvalid_i),
      .m_axi_rready_o     (m_axi_rready_o)
  );

  // The job manager has no descriptor-beat ready, by construction: vtm_desc_fetch registers
  // every beat in the cycle it arrives (no enable other than the valid), and the beat's ring has
  // its descriptor buffer (vtm_desc_check) in the load state waiting for it, since a ring
  // requests a descriptor only while its buffer is empty and not loading, so it has at most one
  // descriptor read in flight and a buffer for all of its beats. The read DMA's descriptor skid
  // therefore never fills and never holds the R channel.
  assign rd_jm_desc_ready = 1'b1;

  for (genvar e = 0; e < NUM_QR; e++) begin : gen_engine
    vtm_tile_buf #(
        .AXI_DW(AXI_DW),
        .SLOTS (SLOTS)
    ) u_tile_buf (
        .clk_i                 (clk_i),
        .rst_ni                (core_rst_n),
        .jm_tb_cmd_valid_i     (jm_tb_cmd_valid[e]),
        .jm_tb_cmd_ready_o     (jm_tb_cmd_ready[e]),
        .jm_tb_cmd_i           (jm_tb_cmd),
        .rd_tb_valid_i         (rd_tb_valid[e]),
        .rd_tb_beat_i          (rd_tb_beat),
        .rd_tb_data_i          (rd_tb_data),
        .tb_jm_slot_free_o     (tb_jm_slot_free[e]),
        .tb_jm_slot_free_slot_o(tb_jm_slot_free_slot[e]),
        .tb_qr_valid_o         (tb_qr_valid[e]),
        .tb_qr_ready_i         (tb_qr_ready[e]),
        .tb_qr_data_o          (tb_qr_data[e]),
        .tb_rep_valid_o        (tb_rep_valid[e]),
        .tb_rep_ready_i        (tb_rep_ready[e]),
        .tb_rep_data_o         (tb_rep_data[e])
    );

    // Clock of the QR engine and its replay. A tile enters with its tile command (the command
    // offered announces it, a cycle before the take) and leaves with its last vector to the
    // distributor, from the engine (TILE_H) or the replay (TILE_Y): the clock runs from the
    // cycle after the command is offered, long before the tile buffer can offer the first
    // element (it waits for the tile's read data), until HANG cycles after the last vector.
    vtm_cg_ctrl #(
        .OCC_W(CgEngOccW),
        .HANG (CgHang)
    ) u_cg (
        .clk_i(clk_i),
        .rst_ni(core_rst_n),
        .clk_o(eng_clk[e]),
        .test_mode_i(test_mode_i),
        .cg_dis_i(regs_cg_dis),
        .enter_i(jm_tb_cmd_valid[e] & jm_tb_cmd_ready[e]),
        .leave_i({
          rep_dist_valid[e] & rep_dist_ready[e] & rep_dist_data[e].last,
          qr_dist_valid[e] & qr_dist_ready[e] & qr_dist_data[e].last
        }),
        .hold_i     (jm_tb_cmd_valid[e] | tb_qr_valid[e] | tb_rep_valid[e] | qr_dist_valid[e] |
                     qr_rep_valid[e] | rep_dist_valid[e]),
        .wake_i(1'b0),
        .gated_o(eng_gated[e])
    );

    vtm_qr_engine #(
        .MOD_MAX(MOD_MAX)
    ) u_qr_engine (
        .clk_i          (eng_clk[e]),
        .rst_ni         (core_rst_n),
        .tb_qr_valid_i  (tb_qr_valid[e]),
        .tb_qr_ready_o  (tb_qr_ready[e]),
        .tb_qr_data_i   (tb_qr_data[e]),
        .qr_dist_valid_o(qr_dist_valid[e]),
        .qr_dist_ready_i(qr_dist_ready[e]),
        .qr_dist_data_o (qr_dist_data[e]),
        .qr_rep_valid_o (qr_rep_valid[e]),
        .qr_rep_ready_i (qr_rep_ready[e]),
        .qr_rep_rec_o   (qr_rep_rec[e]),
        .qr_rep_hdr_o   (qr_rep_hdr[e])
    );

    vtm_rot_replay #(
        .REC_DEPTH(REC_DEPTH)
    ) u_rot_replay (
        .clk_i           (eng_clk[e]),
        .rst_ni          (core_rst_n),
        .qr_rep_valid_i  (qr_rep_valid[e]),
        .qr_rep_ready_o  (qr_rep_ready[e]),
        .qr_rep_rec_i    (qr_rep_rec[e]),
        .qr_rep_hdr_i    (qr_rep_hdr[e]),
        .tb_rep_valid_i  (tb_rep_valid[e]),
        .tb_rep_ready_o  (tb_rep_ready[e]),
        .tb_rep_data_i   (tb_rep_data[e]),
        .rep_dist_valid_o(rep_dist_valid[e]),
        .rep_dist_ready_i(rep_dist_ready[e]),
        .rep_dist_data_o (rep_dist_data[e])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Distribution and detection.
  // ---------------------------------------------------------------------------------------------
  vtm_rz_dist #(
      .NUM_QR       (NUM_QR),
      .REC_DEPTH    (REC_DEPTH),
      .NUM_LANES    (NUM_LANES),
      .LANE_DEPTH   (LANE_DEPTH),
      .REORDER_DEPTH(REORDER_DEPTH)
  ) u_rz_dist (
      .clk_i                   (clk_i),
      .rst_ni                  (core_rst_n),
      .jm_dist_order_valid_i   (jm_dist_order_valid),
      .jm_dist_order_ready_o   (jm_dist_order_ready),
      .jm_dist_order_i         (jm_dist_order),
      .qr_dist_valid_i         (qr_dist_valid),
      .qr_dist_ready_o         (qr_dist_ready),
      .qr_dist_data_i          (qr_dist_data),
      .rep_dist_valid_i        (rep_dist_valid),
      .rep_dist_ready_o        (rep_dist_ready),
      .rep_dist_data_i         (rep_dist_data),
      .dist_jm_rec_free_valid_o(dist_jm_rec_free_valid),
      .dist_jm_rec_free_o      (dist_jm_rec_free),
      .kill_mask_i             (jm_kill_mask),
      .rob_dist_free_i         (rob_dist_free),
      .dist_lane_valid_o       (dist_lane_valid),
      .dist_lane_data_o        (dist_lane_data),
      .lane_dist_credit_i      (lane_dist_credit),
      .dist_dbg_no_credit_o    (dist_dbg_no_credit),
      .dist_dbg_no_slot_o      (dist_dbg_no_slot)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : gen_lane
    // Clock of the lane. A vector is pushed into the lane's input FIFO by the distributor's send
    // (credit based, no ready): the send is a flop of the distributor and wakes the clock for
    // the edge that takes the vector; the lane holds the vector until the output reorder takes
    // its LLRs, and the clock runs HANG cycles beyond. The kill mask is read only at the output
    // of a vector the lane holds, so no change of it is missed while the clock is off.
    vtm_cg_ctrl #(
        .OCC_W(CgLaneOccW),
        .HANG (CgHang)
    ) u_cg (
        .clk_i      (clk_i),
        .rst_ni     (core_rst_n),
        .clk_o      (lane_clk[l]),
        .test_mode_i(test_mode_i),
        .cg_dis_i   (regs_cg_dis),
        .enter_i    (dist_lane_valid[l]),
        .leave_i    ({1'b0, lane_rob_valid[l] & lane_rob_ready[l]}),
        .hold_i     (lane_rob_valid[l]),
        .wake_i     (dist_lane_valid[l]),
        .gated_o    (lane_gated[l])
    );

    vtm_lane #(
        .K_MAX   (K_MAX),
        .MOD_MAX (MOD_MAX),
        .IN_DEPTH(LANE_DEPTH)
    ) u_lane (
        .clk_i             (lane_clk[l]),
        .rst_ni            (core_rst_n),
        .dist_lane_valid_i (dist_lane_valid[l]),
        .dist_lane_data_i  (dist_lane_data),
        .lane_dist_credit_o(lane_dist_credit[l]),
        .kill_mask_i       (jm_kill_mask),
        .lane_rob_valid_o  (lane_rob_valid[l]),
        .lane_rob_ready_i  (lane_rob_ready[l]),
        .lane_rob_data_o   (lane_rob_data[l]),
        .lane_cap_surv_o   (lane_cap_surv[l]),
        .lane_dbg_starved_o(lane_dbg_starved[l]),
        .lane_dbg_dp_hold_o(lane_dbg_dp_hold[l])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Write path.
  // ---------------------------------------------------------------------------------------------
  vtm_out_reorder #(
      .NUM_LANES(NUM_LANES),
      .DEPTH    (REORDER_DEPTH)
  ) u_out_reorder (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .lane_rob_valid_i(lane_rob_valid),
      .lane_rob_ready_o(lane_rob_ready),
      .lane_rob_data_i (lane_rob_data),
      .rob_wr_valid_o  (rob_wr_valid),
      .rob_wr_ready_i  (rob_wr_ready),
      .rob_wr_vec_o    (rob_wr_vec),
      .rob_dist_free_o (rob_dist_free)
  );

  vtm_wr_dma #(
      .AXI_DW(AXI_DW)
  ) u_wr_dma (
      .clk_i                   (clk_i),
      .rst_ni                  (core_rst_n),
      .regs_wr_awcache_i       (regs_axi_awcache),
      .regs_wr_awprot_i        (regs_axi_awprot),
      .kill_mask_i             (jm_kill_mask),
      .rob_wr_valid_i          (rob_wr_valid),
      .rob_wr_ready_o          (rob_wr_ready),
      .rob_wr_vec_i            (rob_wr_vec),
      .jm_wr_status_valid_i    (jm_wr_status_valid),
      .jm_wr_status_ready_o    (jm_wr_status_ready),
      .jm_wr_status_i          (jm_wr_status),
      .wr_jm_retire_valid_o    (wr_jm_retire_valid),
      .wr_jm_retire_o          (wr_jm_retire),
      .wr_jm_status_ack_valid_o(wr_jm_status_ack_valid),
      .wr_jm_status_ack_o      (wr_jm_status_ack),
      .m_axi_awid_o            (m_axi_awid_o),
      .m_axi_awaddr_o          (m_axi_awaddr_o),
      .m_axi_awlen_o           (m_axi_awlen_o),
      .m_axi_awsize_o          (m_axi_awsize_o),
      .m_axi_awburst_o         (m_axi_awburst_o),
      .m_axi_awcache_o         (m_axi_awcache_o),
      .m_axi_awprot_o          (m_axi_awprot_o),
      .m_axi_awvalid_o         (m_axi_awvalid_o),
      .m_axi_awready_i         (m_axi_awready_i),
      .m_axi_wdata_o           (m_axi_wdata_o),
      .m_axi_wstrb_o           (m_axi_wstrb_o),
      .m_axi_wlast_o           (m_axi_wlast_o),
      .m_axi_wvalid_o          (m_axi_wvalid_o),
      .m_axi_wready_i          (m_axi_wready_i),
      .m_axi_bid_i             (m_axi_bid_i),
      .m_axi_bresp_i           (m_axi_bresp_i),
      .m_axi_bvalid_i          (m_axi_bvalid_i),
      .m_axi_bready_o          (m_axi_bready_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Debug unit: observes the interconnect, answers the debug register windows.
  // ---------------------------------------------------------------------------------------------
  // The observed handshakes and status levels, gathered into one struct; the entries of
  // engines and lanes that are not built stay 0.
  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      jm_ring_state[r] = jm_regs_ring_stat[r].state;
    end
    dbg_evt                = '0;
    dbg_evt.m_axi_arvalid  = m_axi_arvalid_o;
    dbg_evt.m_axi_arready  = m_axi_arready_i;
    dbg_evt.m_axi_rvalid   = m_axi_rvalid_i;
    dbg_evt.m_axi_rready   = m_axi_rready_o;
    dbg_evt.m_axi_rlast    = m_axi_rlast_i;
    dbg_evt.m_axi_awvalid  = m_axi_awvalid_o;
    dbg_evt.m_axi_awready  = m_axi_awready_i;
    dbg_evt.m_axi_wvalid   = m_axi_wvalid_o;
    dbg_evt.m_axi_wready   = m_axi_wready_i;
    dbg_evt.m_axi_bvalid   = m_axi_bvalid_i;
    dbg_evt.m_axi_bready   = m_axi_bready_o;
    dbg_evt.desc_last      = rd_jm_desc_valid & rd_jm_desc_beat.last;
    dbg_evt.dist_no_credit = dist_dbg_no_credit;
    dbg_evt.dist_no_slot   = dist_dbg_no_slot;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      dbg_evt.eng[e].jm_tb_cmd_valid = jm_tb_cmd_valid[e];
      dbg_evt.eng[e].jm_tb_cmd_ready = jm_tb_cmd_ready[e];
      dbg_evt.eng[e].tb_qr_valid     = tb_qr_valid[e];
      dbg_evt.eng[e].tb_qr_ready     = tb_qr_ready[e];
      dbg_evt.eng[e].tb_qr_first     = tb_qr_data[e].first;
      dbg_evt.eng[e].tb_qr_last      = tb_qr_data[e].last;
      dbg_evt.eng[e].tb_rep_valid    = tb_rep_valid[e];
      dbg_evt.eng[e].tb_rep_ready    = tb_rep_ready[e];
      dbg_evt.eng[e].tb_rep_last     = tb_rep_data[e].last;
      dbg_evt.eng[e].qr_dist_valid   = qr_dist_valid[e];
      dbg_evt.eng[e].qr_dist_ready   = qr_dist_ready[e];
      dbg_evt.eng[e].qr_dist_last    = qr_dist_data[e].last;
      dbg_evt.eng[e].qr_rep_valid    = qr_rep_valid[e];
      dbg_evt.eng[e].qr_rep_ready    = qr_rep_ready[e];
      dbg_evt.eng[e].rep_dist_valid  = rep_dist_valid[e];
      dbg_evt.eng[e].rep_dist_ready  = rep_dist_ready[e];
      dbg_evt.eng[e].rep_dist_last   = rep_dist_data[e].last;
      dbg_evt.eng[e].gated           = eng_gated[e];
      qr_dist_hdr[e]                 = qr_dist_data[e].hdr;
      rep_dist_hdr[e]                = rep_dist_data[e].hdr;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      dbg_evt.lane[l].dist_lane_valid = dist_lane_valid[l];
      dbg_evt.lane[l].lane_rob_valid  = lane_rob_valid[l];
      dbg_evt.lane[l].lane_rob_ready  = lane_rob_ready[l];
      dbg_evt.lane[l].dp_used         = lane_rob_data[l].dp_used;
      dbg_evt.lane[l].relaxed_fills   = lane_rob_data[l].relaxed_fills;
      dbg_evt.lane[l].starved         = lane_dbg_starved[l];
      dbg_evt.lane[l].dp_hold         = lane_dbg_dp_hold[l];
      dbg_evt.lane[l].gated           = lane_gated[l];
    end
    dbg_evt.throttled[NUM_RINGS-1:0] = jm_dbg_throttled;
  end

  vtm_dbg #(
      .NUM_QR     (NUM_QR),
      .NUM_LANES  (NUM_LANES),
      .NUM_RINGS  (NUM_RINGS),
      .K_MAX      (K_MAX),
      .AXI_DW     (AXI_DW),
      .TRACE_DEPTH(TRACE_DEPTH)
  ) u_dbg (
      .clk_i                (clk_i),
      .rst_ni               (core_rst_n),
      .cdc_regs_req_valid_i (cdc_regs_req_valid),
      .cdc_regs_req_i       (cdc_regs_req),
      .dbg_regs_rsp_o       (dbg_regs_rsp),
      .dbg_regs_cnt_ovf_o   (dbg_regs_cnt_ovf),
      .dbg_regs_trace_full_o(dbg_regs_trace_full),
      .dbg_evt_i            (dbg_evt),
      .jm_dbg_evt_i         (jm_dbg_evt),
      .jm_regs_ring_state_i (jm_ring_state),
      .rd_jm_desc_valid_i   (rd_jm_desc_valid),
      .rd_jm_desc_beat_i    (rd_jm_desc_beat),
      .rd_jm_desc_data_i    (rd_jm_desc_data),
      .jm_tb_cmd_hdr_i      (jm_tb_cmd.hdr),
      .qr_dist_hdr_i        (qr_dist_hdr),
      .rep_dist_hdr_i       (rep_dist_hdr),
      .dist_lane_data_i     (dist_lane_data),
      .lane_rob_data_i      (lane_rob_data),
      .lane_cap_surv_i      (lane_cap_surv)
  );

endmodule
