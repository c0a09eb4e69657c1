// tb_jobmgr: unit testbench top of vtm_job_mgr (unit page "vtm_job_mgr (Job manager)"; chapters
//   "Descriptors and rings", "Registers" (ring registers), "Interfaces between units",
//   "Memory formats").
// Function: clock, reset, the unit at the parameters of the build (with its bound checker
//   vtm_job_mgr_chk), models of the read DMA (jm_rd_model), of the tile buffers and the
//   distributor (jm_tb_model) and of the write DMA (jm_wr_model); ring registers driven as
//   vtm_regs drives them (configuration levels, CTRL pulses registered with the updated
//   configuration, refused writes not passed on); a scoreboard (jm_sb.svh) that checks every
//   descriptor fetch, tile command, tile fetch, tile-order entry, status write, CONS and
//   DONE_COUNT step, state change and interrupt event against the reference model of
//   tb_jobmgr_pkg; and the test named by +TEST=: jm_desc (descriptor validation), jm_ring (ring
//   state machine), jm_ring_abort_end (ABORT in the cycle a drain ends), jm_wrr (weighted
//   round-robin), jm_tiles (tile generation), jm_bw (bandwidth regulation), jm_starve
//   (progress beside single-tile rings), jm_recwait (a light ring among heavy rings while the
//   record entries are scarce). +SEED= seeds the stimulus. A cycle watchdog
//   (+MAX_CYCLES=, default 400,000) fails a test that does not end. Prints TEST PASSED or TEST
//   FAILED and exits non-zero on failure. +TRACE prints the fetch commands, tile commands and
//   slot reports.
// Latency: none (testbench).
// Handshakes: those of the unit's ports.
module tb_jobmgr
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_jm_pkg::*;
  import tb_jobmgr_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 8,
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned K_MAX     = 16,
    parameter int unsigned MOD_MAX_I = 3,
    parameter int unsigned AXI_DW    = 128,
    parameter int unsigned SLOTS     = 12,
    parameter int unsigned REC_DEPTH = 8
);

  localparam vtm_mod_e MOD_MAX = vtm_mod_e'(MOD_MAX_I);
  localparam int unsigned ORDER_DEPTH = NUM_QR * (SLOTS + 8);

  logic clk;
  logic rst_n;
  longint cycle;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------------------------
  // Unit and models.
  // ---------------------------------------------------------------------------------------------
  vtm_ring_cfg_t   [NUM_RINGS-1:0]                ring_cfg;
  vtm_ring_cmd_t   [NUM_RINGS-1:0]                ring_cmd;
  logic                                           llr_inv;
  vtm_ring_stat_t  [NUM_RINGS-1:0]                ring_stat;
  vtm_ring_evt_t   [NUM_RINGS-1:0]                ring_evt;
  logic                                           fetch_valid;
  logic                                           fetch_ready;
  vtm_fetch_cmd_t                                 fetch;
  logic                                           desc_valid;
  vtm_desc_beat_t                                 desc_beat;
  logic            [   AXI_DW-1:0]                desc_data;
  logic                                           rde_valid;
  vtm_rd_err_t                                    rde;
  logic            [   NUM_QR-1:0]                tb_valid;
  logic            [   NUM_QR-1:0]                tb_ready;
  vtm_tile_cmd_t                                  tb_cmd;
  logic            [   NUM_QR-1:0]                slot_free;
  logic            [   NUM_QR-1:0][TB_SLOT_W-1:0] slot_free_slot;
  logic                                           order_valid;
  logic                                           order_ready;
  vtm_dist_order_t                                order;
  logic                                           rec_free_valid;
  vtm_rec_free_t                                  rec_free;
  logic                                           ret_valid;
  vtm_retire_t                                    ret;
  logic                                           st_valid;
  logic                                           st_ready;
  vtm_status_wr_t                                 st;
  logic                                           ack_valid;
  vtm_status_ack_t                                ack;
  vtm_ctx_mask_t                                  kill_mask;
  vtm_jm_dbg_evt_t [NUM_RINGS-1:0]                dbg_evt;
  logic            [NUM_RINGS-1:0]                throttled;

  // Model controls.
  int unsigned                                    rd_ready_pct;
  logic                                           desc_hold;
  logic                                           desc_burst;
  int unsigned                                    rd_err_ring;
  logic                                           rd_err_arm;
  logic                                           rd_tile_fetch;
  int unsigned                                    rd_errors;
  int unsigned                                    tb_cmd_pct;
  logic                                           tb_hold;
  int unsigned                                    tb_out_gap;
  int unsigned                                    tb_rec_lat;
  logic                                           dist_hold;
  int unsigned                                    tb_busy_slots;
  int unsigned                                    tb_errors;
  logic                                           wr_hold;
  int unsigned                                    st_pct;
  int unsigned                                    st_err_ring;
  logic                                           st_err_arm;
  int unsigned                                    wr_err_ring;
  logic                                           wr_err_arm;
  int unsigned                                    wr_errors;

  vtm_job_mgr #(
      .NUM_RINGS  (NUM_RINGS),
      .NUM_QR     (NUM_QR),
      .K_MAX      (K_MAX),
      .MOD_MAX    (MOD_MAX),
      .AXI_DW     (AXI_DW),
      .SLOTS      (SLOTS),
      .REC_DEPTH  (REC_DEPTH),
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .regs_jm_ring_cfg_i      (ring_cfg),
      .regs_jm_ring_cmd_i      (ring_cmd),
      .regs_jm_llr_inv_i       (llr_inv),
      .jm_regs_ring_stat_o     (ring_stat),
      .jm_regs_ring_evt_o      (ring_evt),
      .jm_rd_fetch_valid_o     (fetch_valid),
      .jm_rd_fetch_ready_i     (fetch_ready),
      .jm_rd_fetch_o           (fetch),
      .rd_jm_desc_valid_i      (desc_valid),
      .rd_jm_desc_beat_i       (desc_beat),
      .rd_jm_desc_data_i       (desc_data),
      .rd_jm_err_valid_i       (rde_valid),
      .rd_jm_err_i             (rde),
      .jm_tb_cmd_valid_o       (tb_valid),
      .jm_tb_cmd_ready_i       (tb_ready),
      .jm_tb_cmd_o             (tb_cmd),
      .tb_jm_slot_free_i       (slot_free),
      .tb_jm_slot_free_slot_i  (slot_free_slot),
      .jm_dist_order_valid_o   (order_valid),
      .jm_dist_order_ready_i   (order_ready),
      .jm_dist_order_o         (order),
      .dist_jm_rec_free_valid_i(rec_free_valid),
      .dist_jm_rec_free_i      (rec_free),
      .wr_jm_retire_valid_i    (ret_valid),
      .wr_jm_retire_i          (ret),
      .jm_wr_status_valid_o    (st_valid),
      .jm_wr_status_ready_i    (st_ready),
      .jm_wr_status_o          (st),
      .wr_jm_status_ack_valid_i(ack_valid),
      .wr_jm_status_ack_i      (ack),
      .jm_kill_mask_o          (kill_mask),
      .jm_dbg_evt_o            (dbg_evt),
      .jm_dbg_throttled_o      (throttled)
  );

  jm_rd_model #(
      .NUM_RINGS(NUM_RINGS),
      .AXI_DW   (AXI_DW)
  ) u_rd (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .fetch_valid_i(fetch_valid),
      .fetch_ready_o(fetch_ready),
      .fetch_i      (fetch),
      .desc_valid_o (desc_valid),
      .desc_beat_o  (desc_beat),
      .desc_data_o  (desc_data),
      .err_valid_o  (rde_valid),
      .err_o        (rde),
      .ready_pct_i  (rd_ready_pct),
      .desc_hold_i  (desc_hold),
      .desc_burst_i (desc_burst),
      .rd_err_ring_i(rd_err_ring),
      .rd_err_arm_i (rd_err_arm),
      .tile_fetch_o (rd_tile_fetch),
      .errors_o     (rd_errors)
  );

  jm_tb_model #(
      .NUM_QR(NUM_QR),
      .SLOTS (SLOTS)
  ) u_tb (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (tb_valid),
      .cmd_ready_o     (tb_ready),
      .cmd_i           (tb_cmd),
      .fetch_valid_i   (fetch_valid),
      .fetch_ready_i   (fetch_ready),
      .fetch_i         (fetch),
      .slot_free_o     (slot_free),
      .slot_free_slot_o(slot_free_slot),
      .order_valid_i   (order_valid),
      .order_ready_o   (order_ready),
      .order_i         (order),
      .rec_free_valid_o(rec_free_valid),
      .rec_free_o      (rec_free),
      .cmd_pct_i       (tb_cmd_pct),
      .out_gap_i       (tb_out_gap),
      .rec_lat_i       (tb_rec_lat),
      .tb_hold_i       (tb_hold),
      .dist_hold_i     (dist_hold),
      .busy_slots_o    (tb_busy_slots),
      .errors_o        (tb_errors)
  );

  jm_wr_model #(
      .NUM_RINGS(NUM_RINGS)
  ) u_wr (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .retire_valid_o(ret_valid),
      .retire_o      (ret),
      .status_valid_i(st_valid),
      .status_ready_o(st_ready),
      .status_i      (st),
      .ack_valid_o   (ack_valid),
      .ack_o         (ack),
      .wr_hold_i     (wr_hold),
      .status_pct_i  (st_pct),
      .st_err_ring_i (st_err_ring),
      .st_err_arm_i  (st_err_arm),
      .wr_err_ring_i (wr_err_ring),
      .wr_err_arm_i  (wr_err_arm),
      .errors_o      (wr_errors)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // Scoreboard, register driver tasks, common test steps.
  `include "jm_sb.svh"
  `include "jm_regs_drv.svh"
  `include "jm_steps.svh"
  // Tests.
  `include "jm_test_desc.svh"
  `include "jm_test_ring.svh"
  `include "jm_test_wrr.svh"
  `include "jm_test_tiles.svh"
  `include "jm_test_bw.svh"
  `include "jm_test_starve.svh"
  `include "jm_test_recwait.svh"

  // Cycle watchdog: a test still running after max_cycles clock cycles fails.
  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST ERROR: watchdog, test still running after %0d cycles", max_cycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  initial begin
    string name;
    int seed;
    cycle = 0;
    errors = 0;
    rd_ready_pct = 80;
    desc_hold = 1'b0;
    desc_burst = 1'b0;
    rd_err_ring = 32'hFFFF_FFFF;
    rd_err_arm = 1'b0;
    tb_cmd_pct = 80;
    tb_hold = 1'b0;
    tb_out_gap = 0;
    tb_rec_lat = 0;
    dist_hold = 1'b0;
    wr_hold = 1'b0;
    st_pct = 70;
    st_err_ring = 32'hFFFF_FFFF;
    st_err_arm = 1'b0;
    wr_err_ring = 32'hFFFF_FFFF;
    wr_err_arm = 1'b0;
    ring_cfg = '0;
    // Bandwidth regulation off, the burst at its reset value (as vtm_regs resets them).
    for (int r = 0; r < NUM_RINGS; r++) ring_cfg[r].bw_burst = BW_BURST_W'(BW_BURST_RESET);
    ring_cmd = '0;
    llr_inv = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "jm_tiles";
    void'($urandom(seed));
    $display("%s: NUM_RINGS=%0d NUM_QR=%0d K_MAX=%0d MOD_MAX=%0d AXI_DW=%0d SLOTS=%0d seed %0d",
             name, NUM_RINGS, NUM_QR, K_MAX, MOD_MAX_I, AXI_DW, SLOTS, seed);
    llr_inv = 1'($urandom);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    case (name)
      "jm_desc": test_desc();
      "jm_ring": test_ring();
      "jm_ring_abort_end": test_ring_abort_end();
      "jm_wrr": test_wrr();
      "jm_tiles": test_tiles();
      "jm_bw": test_bw();
      "jm_starve": test_starve();
      "jm_recwait": test_recwait();
      default: begin
        $display("TEST ERROR: unknown test %s", name);
        errors++;
      end
    endcase
    finish_test(name);
  end

endmodule
