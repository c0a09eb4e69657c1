// vtm_job_mgr: job manager: descriptor rings, tile generation and dispatch, job completion.
// Function: NUM_RINGS rings (vtm_ring_ctrl) with doorbells, descriptor prefetch into a
//   per-ring buffer (vtm_desc_fetch, vtm_desc_check) and validation, two job contexts per ring,
//   a tile generator per ring (vtm_tile_gen), weighted round-robin dispatch at tile granularity
//   to NUM_QR engines with free slots, record entries for groups of more than one tile and the
//   tile-order FIFO (vtm_tile_disp, vtm_jm_rec_alloc), fetch commands for descriptors, H and y,
//   completion in ring order with status write-back (vtm_status_arb), kill mask, drain, abort
//   and error halts, ring state and interrupt events for vtm_regs. A token bucket per ring
//   (vtm_jm_bw_bucket) regulates the ring's bandwidth: a ring with too few tokens for its next
//   tile or descriptor read is not eligible for it; with regulation off nothing changes.
// Latency: doorbell to descriptor fetch command about 4 cycles; last descriptor beat to the
//   tile command about 6 cycles and to the H fetch one cycle later.
// Handshakes: fetch commands, tile commands, tile order and status writes are valid/ready;
//   descriptor beats, read errors, slot-free, record-free, retire and status acknowledges are
//   pulses with no back-pressure; register levels and pulses toward vtm_regs; kill mask is a
//   level.
// Reset: control state resets; datapath registers have enables.
module vtm_job_mgr
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_jm_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = 8,
    parameter int unsigned NUM_QR      = 2,
    parameter int unsigned K_MAX       = 16,
    parameter vtm_mod_e    MOD_MAX     = MOD_QAM256,
    parameter int unsigned AXI_DW      = 128,
    parameter int unsigned SLOTS       = 2,
    parameter int unsigned REC_DEPTH   = 8,
    parameter int unsigned ORDER_DEPTH = 8 * NUM_QR
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Register file: ring configuration and control pulses, global LLR sign bit
    input  vtm_ring_cfg_t   [NUM_RINGS-1:0]                regs_jm_ring_cfg_i,
    input  vtm_ring_cmd_t   [NUM_RINGS-1:0]                regs_jm_ring_cmd_i,
    input  logic                                           regs_jm_llr_inv_i,
    // Register file: ring state and interrupt events
    output vtm_ring_stat_t  [NUM_RINGS-1:0]                jm_regs_ring_stat_o,
    output vtm_ring_evt_t   [NUM_RINGS-1:0]                jm_regs_ring_evt_o,
    // Read DMA: fetch commands (descriptors, H, y)
    output logic                                           jm_rd_fetch_valid_o,
    input  logic                                           jm_rd_fetch_ready_i,
    output vtm_fetch_cmd_t                                 jm_rd_fetch_o,
    // Read DMA: descriptor beats (always accepted)
    input  logic                                           rd_jm_desc_valid_i,
    input  vtm_desc_beat_t                                 rd_jm_desc_beat_i,
    input  logic            [   AXI_DW-1:0]                rd_jm_desc_data_i,
    // Read DMA: H/y read error, one pulse per failing burst
    input  logic                                           rd_jm_err_valid_i,
    input  vtm_rd_err_t                                    rd_jm_err_i,
    // Tile buffers: tile commands (valid per engine, shared command) and slot-free pulses
    output logic            [   NUM_QR-1:0]                jm_tb_cmd_valid_o,
    input  logic            [   NUM_QR-1:0]                jm_tb_cmd_ready_i,
    output vtm_tile_cmd_t                                  jm_tb_cmd_o,
    input  logic            [   NUM_QR-1:0]                tb_jm_slot_free_i,
    input  logic            [   NUM_QR-1:0][TB_SLOT_W-1:0] tb_jm_slot_free_slot_i,
    // Distributor: tile-order FIFO (engine and kind per dispatched tile)
    output logic                                           jm_dist_order_valid_o,
    input  logic                                           jm_dist_order_ready_i,
    output vtm_dist_order_t                                jm_dist_order_o,
    // Distributor: the last vector of a group with a record entry has left (pulse)
    input  logic                                           dist_jm_rec_free_valid_i,
    input  vtm_rec_free_t                                  dist_jm_rec_free_i,
    // Write DMA: retired vectors
    input  logic                                           wr_jm_retire_valid_i,
    input  vtm_retire_t                                    wr_jm_retire_i,
    // Write DMA: status write-back and its acknowledge
    output logic                                           jm_wr_status_valid_o,
    input  logic                                           jm_wr_status_ready_i,
    output vtm_status_wr_t                                 jm_wr_status_o,
    input  logic                                           wr_jm_status_ack_valid_i,
    input  vtm_status_ack_t                                wr_jm_status_ack_i,
    // Kill mask to the distributor, lanes and write DMA
    output vtm_ctx_mask_t                                  jm_kill_mask_o,
    // Job events per ring for the debug unit (pulses), and the rings' throttled state (levels)
    output vtm_jm_dbg_evt_t [NUM_RINGS-1:0]                jm_dbg_evt_o,
    output logic            [NUM_RINGS-1:0]                jm_dbg_throttled_o
);

  localparam int unsigned FetchW = $bits(vtm_fetch_cmd_t);

  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_rings_check
    $error("vtm_job_mgr: NUM_RINGS must be 1..RINGS_LIMIT");
  end
  if (NUM_QR < 1 || NUM_QR > QR_LIMIT) begin : gen_qr_check
    $error("vtm_job_mgr: NUM_QR must be 1..QR_LIMIT");
  end
  if (K_MAX < 1 || K_MAX > K_LIMIT) begin : gen_k_check
    $error("vtm_job_mgr: K_MAX must be 1..K_LIMIT");
  end
  if (AXI_DW != 64 && AXI_DW != 128) begin : gen_dw_check
    $error("vtm_job_mgr: AXI_DW must be 64 or 128");
  end

  // Descriptor fetch.
  logic            [NUM_RINGS-1:0]                         desc_req;
  logic            [NUM_RINGS-1:0]                         desc_req_ok;
  logic            [NUM_RINGS-1:0][AXI_AW-1:RING_BASE_LSB] desc_req_addr;
  logic            [NUM_RINGS-1:0]                         desc_req_take;
  logic                                                    desc_cmd_valid;
  logic                                                    desc_cmd_ready;
  vtm_fetch_cmd_t                                          desc_cmd;
  logic                                                    sel_desc;
  logic                                                    tile_hold_q;
  logic                                                    beat_valid;
  vtm_desc_beat_t                                          beat;
  logic            [   AXI_DW-1:0]                         beat_data;
  // Descriptor buffers.
  logic            [NUM_RINGS-1:0]                         dc_load;
  logic            [NUM_RINGS-1:0]                         dc_take;
  logic            [NUM_RINGS-1:0]                         dc_discard;
  logic            [NUM_RINGS-1:0]                         dc_busy;
  logic            [NUM_RINGS-1:0]                         dc_full;
  logic            [NUM_RINGS-1:0]                         dc_done;
  vtm_status_e     [NUM_RINGS-1:0]                         dc_status;
  vtm_jm_desc_t    [NUM_RINGS-1:0]                         dc_desc;
  // Tile generators and dispatch.
  logic            [NUM_RINGS-1:0]                         gen_start;
  logic            [NUM_RINGS-1:0]                         gen_slot;
  logic            [NUM_RINGS-1:0]                         gen_stop;
  logic            [NUM_RINGS-1:0]                         gen_busy;
  logic            [NUM_RINGS-1:0]                         gen_done;
  logic            [NUM_RINGS-1:0]                         tile_req;
  logic            [NUM_RINGS-1:0]                         tile_valid;
  vtm_jm_tile_t    [NUM_RINGS-1:0]                         tile;
  logic            [NUM_RINGS-1:0]                         tile_take;
  logic            [NUM_RINGS-1:0][          WEIGHT_W-1:0] ring_weight;
  // Bandwidth regulation.
  logic            [NUM_RINGS-1:0]                         tile_bw_ok;
  logic            [NUM_RINGS-1:0]                         tile_bw_wait;
  logic            [NUM_RINGS-1:0]                         desc_bw_ok;
  vtm_ring_stat_t  [NUM_RINGS-1:0]                         ring_stat;
  logic            [NUM_RINGS-1:0][        BW_LEVEL_W-1:0] bw_level;
  logic                                                    tile_fetch_valid;
  logic                                                    tile_fetch_ready;
  vtm_fetch_cmd_t                                          tile_fetch;
  // Fetch port.
  logic                                                    fetch_valid;
  logic                                                    fetch_ready;
  vtm_fetch_cmd_t                                          fetch_cmd;
  logic            [   FetchW-1:0]                         fetch_out;
  // Completion.
  logic            [NUM_RINGS-1:0]                         sw_req;
  vtm_status_wr_t  [NUM_RINGS-1:0]                         sw;
  logic            [NUM_RINGS-1:0]                         sw_take;
  logic            [NUM_RINGS-1:0][      CTX_PER_RING-1:0] ring_kill;
  logic            [NUM_RINGS-1:0][      CTX_PER_RING-1:0] ring_ctx_free;
  logic            [CTX_LIMIT-1:0]                         ctx_free;
  // Registered input pulses.
  logic                                                    ret_valid_q;
  vtm_retire_t                                             ret_q;
  logic                                                    rde_valid_q;
  vtm_rd_err_t                                             rde_q;
  logic                                                    ack_valid_q;
  vtm_status_ack_t                                         ack_q;
  vtm_ctx_mask_t                                           kill_q;

  // ---------------------------------------------------------------------------------------------
  // Input pulses are registered once and seen by every ring.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
      rde_valid_q <= 1'b0;
      ack_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= wr_jm_retire_valid_i;
      rde_valid_q <= rd_jm_err_valid_i;
      ack_valid_q <= wr_jm_status_ack_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_jm_retire_valid_i) begin
      ret_q <= wr_jm_retire_i;
    end
    if (rd_jm_err_valid_i) begin
      rde_q <= rd_jm_err_i;
    end
    if (wr_jm_status_ack_valid_i) begin
      ack_q <= wr_jm_status_ack_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Descriptor fetch commands and beats.
  // ---------------------------------------------------------------------------------------------
  vtm_desc_fetch #(
      .NUM_RINGS(NUM_RINGS),
      .AXI_DW   (AXI_DW)
  ) u_desc_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (desc_req_ok),
      .req_addr_i  (desc_req_addr),
      .req_take_o  (desc_req_take),
      .cmd_valid_o (desc_cmd_valid),
      .cmd_ready_i (desc_cmd_ready),
      .cmd_o       (desc_cmd),
      .rd_valid_i  (rd_jm_desc_valid_i),
      .rd_beat_i   (rd_jm_desc_beat_i),
      .rd_data_i   (rd_jm_desc_data_i),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .beat_data_o (beat_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Per ring: descriptor buffer, tile generator, ring controller.
  // ---------------------------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_ring
    assign ring_weight[r] = regs_jm_ring_cfg_i[r].weight;

    vtm_desc_check #(
        .RING   (r),
        .K_MAX  (K_MAX),
        .MOD_MAX(MOD_MAX),
        .AXI_DW (AXI_DW)
    ) u_desc_check (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .beat_valid_i(beat_valid),
        .beat_i      (beat),
        .beat_data_i (beat_data),
        .load_i      (dc_load[r]),
        .take_i      (dc_take[r]),
        .discard_i   (dc_discard[r]),
        .busy_o      (dc_busy[r]),
        .full_o      (dc_full[r]),
        .done_o      (dc_done[r]),
        .status_o    (dc_status[r]),
        .desc_o      (dc_desc[r])
    );

    vtm_tile_gen #(
        .RING  (r),
        .AXI_DW(AXI_DW)
    ) u_tile_gen (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (gen_start[r]),
        .start_slot_i (gen_slot[r]),
        .start_desc_i (dc_desc[r]),
        .llr_inv_i    (regs_jm_llr_inv_i),
        .stop_i       (gen_stop[r]),
        .single_step_i(regs_jm_ring_cfg_i[r].single_step),
        .step_i       (regs_jm_ring_cmd_i[r].step_req),
        .abort_i      (jm_dbg_evt_o[r].abort_acc),
        .tile_req_o   (tile_req[r]),
        .tile_valid_o (tile_valid[r]),
        .tile_o       (tile[r]),
        .take_i       (tile_take[r]),
        .busy_o       (gen_busy[r]),
        .done_o       (gen_done[r])
    );

    vtm_ring_ctrl #(
        .RING(r)
    ) u_ring_ctrl (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg_i       (regs_jm_ring_cfg_i[r]),
        .cmd_i       (regs_jm_ring_cmd_i[r]),
        .stat_o      (ring_stat[r]),
        .evt_o       (jm_regs_ring_evt_o[r]),
        .fetch_req_o (desc_req[r]),
        .fetch_addr_o(desc_req_addr[r]),
        .fetch_take_i(desc_req_take[r]),
        .dc_load_o   (dc_load[r]),
        .dc_take_o   (dc_take[r]),
        .dc_discard_o(dc_discard[r]),
        .dc_busy_i   (dc_busy[r]),
        .dc_full_i   (dc_full[r]),
        .dc_done_i   (dc_done[r]),
        .dc_status_i (dc_status[r]),
        .dc_flags_i  (dc_desc[r].flags),
        .dc_tag_i    (dc_desc[r].tag),
        .gen_start_o (gen_start[r]),
        .gen_slot_o  (gen_slot[r]),
        .gen_stop_o  (gen_stop[r]),
        .gen_busy_i  (gen_busy[r]),
        .gen_done_i  (gen_done[r]),
        .tile_take_i (tile_take[r]),
        .tile_nvec_i (tile[r].hdr.nvec),
        .ret_valid_i (ret_valid_q),
        .ret_i       (ret_q),
        .rde_valid_i (rde_valid_q),
        .rde_i       (rde_q),
        .sw_req_o    (sw_req[r]),
        .sw_o        (sw[r]),
        .sw_take_i   (sw_take[r]),
        .ack_valid_i (ack_valid_q),
        .ack_i       (ack_q),
        .kill_o      (ring_kill[r]),
        .ctx_free_o  (ring_ctx_free[r]),
        .dbg_o       (jm_dbg_evt_o[r])
    );

    // Bandwidth regulation: a descriptor request goes to the arbiter only with its tokens.
    vtm_jm_bw_bucket #(
        .AXI_DW(AXI_DW)
    ) u_bw_bucket (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cfg_en_i        (regs_jm_ring_cfg_i[r].bw_en),
        .cfg_rate_i      (regs_jm_ring_cfg_i[r].bw_rate),
        .cfg_burst_i     (regs_jm_ring_cfg_i[r].bw_burst),
        .tile_valid_i    (tile_valid[r]),
        .tile_bw_h_i     (tile[r].bw_h),
        .tile_bw_y_i     (tile[r].bw_y),
        .tile_bw_llr_i   (tile[r].bw_llr),
        .tile_bw_status_i(tile[r].bw_status),
        .tile_take_i     (tile_take[r]),
        .desc_req_i      (desc_req[r]),
        .desc_take_i     (desc_req_take[r]),
        .tile_ok_o       (tile_bw_ok[r]),
        .tile_wait_o     (tile_bw_wait[r]),
        .desc_ok_o       (desc_bw_ok[r]),
        .throttled_o     (jm_dbg_throttled_o[r]),
        .level_o         (bw_level[r])
    );

    assign desc_req_ok[r] = desc_req[r] & desc_bw_ok[r];

    always_comb begin
      jm_regs_ring_stat_o[r]          = ring_stat[r];
      jm_regs_ring_stat_o[r].bw_level = bw_level[r];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tile dispatch.
  // ---------------------------------------------------------------------------------------------
  // Contexts freed, bit ring * 2 + slot (contexts of rings not built never free).
  assign ctx_free = vtm_ctx_mask_t'(ring_ctx_free);

  vtm_tile_disp #(
      .NUM_RINGS  (NUM_RINGS),
      .NUM_QR     (NUM_QR),
      .SLOTS      (SLOTS),
      .REC_DEPTH  (REC_DEPTH),
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_tile_disp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tile_req_i         (tile_req),
      .tile_valid_i       (tile_valid),
      .tile_i             (tile),
      .weight_i           (ring_weight),
      .tile_take_o        (tile_take),
      .tile_bw_ok_i       (tile_bw_ok),
      .tile_bw_wait_i     (tile_bw_wait),
      .tb_cmd_valid_o     (jm_tb_cmd_valid_o),
      .tb_cmd_ready_i     (jm_tb_cmd_ready_i),
      .tb_cmd_o           (jm_tb_cmd_o),
      .tb_slot_free_i     (tb_jm_slot_free_i),
      .tb_slot_free_slot_i(tb_jm_slot_free_slot_i),
      .rec_free_valid_i   (dist_jm_rec_free_valid_i),
      .rec_free_i         (dist_jm_rec_free_i),
      .ctx_free_i         (ctx_free),
      .fetch_valid_o      (tile_fetch_valid),
      .fetch_ready_i      (tile_fetch_ready),
      .fetch_cmd_o        (tile_fetch),
      .order_valid_o      (jm_dist_order_valid_o),
      .order_ready_i      (jm_dist_order_ready_i),
      .order_o            (jm_dist_order_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Fetch port: descriptor commands first (at most one per job, and on the single-vector
  // latency path), then tile commands; a skid buffer registers the port in both directions. A
  // tile command offered and not taken keeps the port until it is taken (tile_hold_q), so the
  // offered command never changes while it waits.
  // ---------------------------------------------------------------------------------------------
  assign sel_desc         = desc_cmd_valid & ~tile_hold_q;
  assign fetch_valid      = desc_cmd_valid | tile_fetch_valid;
  assign fetch_cmd        = sel_desc ? desc_cmd : tile_fetch;
  assign desc_cmd_ready   = fetch_ready & ~tile_hold_q;
  assign tile_fetch_ready = fetch_ready & ~sel_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_hold_q <= 1'b0;
    end else begin
      tile_hold_q <= tile_fetch_valid & ~sel_desc & ~fetch_ready;
    end
  end

  vtm_skid #(
      .WIDTH(FetchW)
  ) u_fetch_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fetch_valid),
      .in_ready_o (fetch_ready),
      .in_data_i  (fetch_cmd),
      .out_valid_o(jm_rd_fetch_valid_o),
      .out_ready_i(jm_rd_fetch_ready_i),
      .out_data_o (fetch_out)
  );

  assign jm_rd_fetch_o = vtm_fetch_cmd_t'(fetch_out);

  // ---------------------------------------------------------------------------------------------
  // Status write-back.
  // ---------------------------------------------------------------------------------------------
  vtm_status_arb #(
      .NUM_RINGS(NUM_RINGS)
  ) u_status_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(sw_req),
      .req_i      (sw),
      .req_take_o (sw_take),
      .wr_valid_o (jm_wr_status_valid_o),
      .wr_ready_i (jm_wr_status_ready_i),
      .wr_o       (jm_wr_status_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Kill mask: bit ring * 2 + slot, registered.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
    end else begin
      kill_q <= vtm_ctx_mask_t'(ring_kill);
    end
  end

  assign jm_kill_mask_o = kill_q;

endmodule
