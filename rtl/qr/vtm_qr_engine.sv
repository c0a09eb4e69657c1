// vtm_qr_engine: QR decomposition of one NR x NT H per tile by CORDIC Givens rotations, with the
//   tile's y vectors rotated alongside (z = Q^H y), R scaled by the constellation constant.
// Function: the hybrid scheme of Thesis "VLSI Implementation of Digital Signal Processing
//   Algorithms for MIMO Detection and Channel Pre-Processing", sections 5.4 to 5.6, bit-true to
//   the specification chapter "QR decomposition by CORDIC". Input controller and S1 (2D
//   processor, IM 0 as the elements stream in), S2 (4D/2D configurable processor: RE 0 of
//   NR = 4, IM 1), S3 (Householder 3D: the RE pass with three rows), S4 (2D: the rest), output
//   controller (normalisation, vectors, direction record), global controller (admission). Each
//   compute stage has its register bank, operand multiplexers and stage controller; a tile moves
//   on when its stage has issued its operations, its last results following it.
// Latency: 175 cycles for 4 x 4 with four y from the first element taken to the first vector
//   valid, in an idle engine (make run-tb_qr_perf); fewer passes and less latency for smaller
//   NT. Interval: one 4 x 4 tile with four y every 39 cycles at most (admission spacing).
// Handshakes: tb_qr, qr_dist and qr_rep valid/ready; outputs held while not accepted.
module vtm_qr_engine
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter vtm_mod_e MOD_MAX = MOD_QAM256
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Elements from the tile buffer, in the input schedule
    input  logic          tb_qr_valid_i,
    output logic          tb_qr_ready_o,
    input  vtm_qr_in_t    tb_qr_data_i,
    // R and z to the distributor, one vector per transfer
    output logic          qr_dist_valid_o,
    input  logic          qr_dist_ready_i,
    output vtm_qr_vec_t   qr_dist_data_o,
    // Direction record per H to the rotation replay
    output logic          qr_rep_valid_o,
    input  logic          qr_rep_ready_i,
    output vtm_dirrec_t   qr_rep_rec_o,
    // Header of the tile whose record is on qr_rep_rec_o (record entry), valid with it
    output vtm_tile_hdr_t qr_rep_hdr_o
);

  localparam int unsigned S2Slots = 4;
  localparam int unsigned S3Slots = 2;
  localparam int unsigned S4Slots = 2;
  localparam int unsigned BusyW = S2Slots + S3Slots + S4Slots + 1;
  // Tiles admitted at once, counted from the first element taken to the first vector taken: the
  // 40-cycle interval at the 4 x 4 latency (200 / 40); the spacing of full-size tiles (39
  // cycles, about the engine's own period for them) keeps a back-to-back stream of them from
  // queueing inside.
  localparam int unsigned TilesMax = 5;
  localparam int unsigned FullGap = 39;

  if ((MOD_MAX != MOD_QAM256) && (MOD_MAX != MOD_QAM64)) begin : gen_mod_check
    $error("vtm_qr_engine: MOD_MAX must be MOD_QAM256 or MOD_QAM64");
  end
  if ((NT_MAX != 4) || (NR_MAX != 4) || (Y_PER_TILE != 4)) begin : gen_size_check
    $error("vtm_qr_engine: the pass table and stage mapping are written for 4 x 4, four y");
  end

  // Links between neighbouring stages: k = 0 is S1 -> S2, 1 S2 -> S3, 2 S3 -> S4, 3 S4 -> out.
  logic         [      3:0]                load_ready;
  logic         [      3:0][QR_SLOT_W-1:0] load_slot;
  logic         [      3:0]                load_valid;
  vtm_qr_mat_t  [      3:0]                load_mat;
  vtm_qr_tags_t [      3:0]                load_tags;
  vtm_qr_meta_t [      3:0]                load_meta;
  logic         [      3:0]                load_busy;
  vtm_qr_wr_t   [      3:0]                fwd;
  logic         [      3:0]                done_valid;
  logic         [      3:0][QR_SLOT_W-1:0] done_slot;
  logic         [BusyW-1:0]                stage_busy;
  logic                                    admit;
  logic                                    unused_busy;
  logic                                    tile_out;

  vtm_qr_global_ctrl #(
      .STAGE_SLOTS(BusyW),
      .TILES_MAX  (TilesMax),
      .FULL_GAP   (FullGap)
  ) u_global_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_kind_i      (tb_qr_data_i.hdr.kind),
      .in_group_last_i(tb_qr_data_i.hdr.group_last),
      .in_nr_i        (tb_qr_data_i.hdr.params.nr),
      .in_nt_i        (tb_qr_data_i.hdr.params.nt),
      .in_nvec_i      (tb_qr_data_i.hdr.nvec),
      .rep_valid_i    (qr_rep_valid_o),
      .rep_ready_i    (qr_rep_ready_i),
      .tile_in_i      (tb_qr_valid_i & tb_qr_ready_o & tb_qr_data_i.first),
      .tile_out_i     (tile_out),
      .stage_busy_i   (stage_busy),
      .admit_o        (admit),
      .busy_o         (unused_busy)
  );

  vtm_qr_in_stage #(
      .S2_SLOTS(S2Slots)
  ) u_s1 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tb_qr_valid_i  (tb_qr_valid_i),
      .tb_qr_ready_o  (tb_qr_ready_o),
      .tb_qr_data_i   (tb_qr_data_i),
      .admit_i        (admit),
      .s2_load_ready_i(load_ready[0]),
      .s2_load_slot_i (load_slot[0]),
      .s2_load_valid_o(load_valid[0]),
      .s2_load_mat_o  (load_mat[0]),
      .s2_load_tags_o (load_tags[0]),
      .s2_load_meta_o (load_meta[0]),
      .s2_load_busy_o (load_busy[0]),
      .s2_fwd_o       (fwd[0]),
      .s2_done_valid_o(done_valid[0]),
      .s2_done_slot_o (done_slot[0])
  );

  vtm_qr_stage #(
      .STAGE     (QR_S2),
      .SLOTS     (S2Slots),
      .NEXT_SLOTS(S3Slots)
  ) u_s2 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prev_load_ready_o(load_ready[0]),
      .prev_load_slot_o (load_slot[0]),
      .prev_load_valid_i(load_valid[0]),
      .prev_load_mat_i  (load_mat[0]),
      .prev_load_tags_i (load_tags[0]),
      .prev_load_meta_i (load_meta[0]),
      .prev_load_busy_i (load_busy[0]),
      .prev_fwd_i       (fwd[0]),
      .prev_done_valid_i(done_valid[0]),
      .prev_done_slot_i (done_slot[0]),
      .next_load_ready_i(load_ready[1]),
      .next_load_slot_i (load_slot[1]),
      .next_load_valid_o(load_valid[1]),
      .next_load_mat_o  (load_mat[1]),
      .next_load_tags_o (load_tags[1]),
      .next_load_meta_o (load_meta[1]),
      .next_load_busy_o (load_busy[1]),
      .next_fwd_o       (fwd[1]),
      .next_done_valid_o(done_valid[1]),
      .next_done_slot_o (done_slot[1]),
      .busy_o           (stage_busy[S2Slots-1:0])
  );

  vtm_qr_stage #(
      .STAGE     (QR_S3),
      .SLOTS     (S3Slots),
      .NEXT_SLOTS(S4Slots)
  ) u_s3 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prev_load_ready_o(load_ready[1]),
      .prev_load_slot_o (load_slot[1]),
      .prev_load_valid_i(load_valid[1]),
      .prev_load_mat_i  (load_mat[1]),
      .prev_load_tags_i (load_tags[1]),
      .prev_load_meta_i (load_meta[1]),
      .prev_load_busy_i (load_busy[1]),
      .prev_fwd_i       (fwd[1]),
      .prev_done_valid_i(done_valid[1]),
      .prev_done_slot_i (done_slot[1]),
      .next_load_ready_i(load_ready[2]),
      .next_load_slot_i (load_slot[2]),
      .next_load_valid_o(load_valid[2]),
      .next_load_mat_o  (load_mat[2]),
      .next_load_tags_o (load_tags[2]),
      .next_load_meta_o (load_meta[2]),
      .next_load_busy_o (load_busy[2]),
      .next_fwd_o       (fwd[2]),
      .next_done_valid_o(done_valid[2]),
      .next_done_slot_o (done_slot[2]),
      .busy_o           (stage_busy[S2Slots+S3Slots-1:S2Slots])
  );

  vtm_qr_stage #(
      .STAGE     (QR_S4),
      .SLOTS     (S4Slots),
      .NEXT_SLOTS(1)
  ) u_s4 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prev_load_ready_o(load_ready[2]),
      .prev_load_slot_o (load_slot[2]),
      .prev_load_valid_i(load_valid[2]),
      .prev_load_mat_i  (load_mat[2]),
      .prev_load_tags_i (load_tags[2]),
      .prev_load_meta_i (load_meta[2]),
      .prev_load_busy_i (load_busy[2]),
      .prev_fwd_i       (fwd[2]),
      .prev_done_valid_i(done_valid[2]),
      .prev_done_slot_i (done_slot[2]),
      .next_load_ready_i(load_ready[3]),
      .next_load_slot_i (load_slot[3]),
      .next_load_valid_o(load_valid[3]),
      .next_load_mat_o  (load_mat[3]),
      .next_load_tags_o (load_tags[3]),
      .next_load_meta_o (load_meta[3]),
      .next_load_busy_o (load_busy[3]),
      .next_fwd_o       (fwd[3]),
      .next_done_valid_o(done_valid[3]),
      .next_done_slot_o (done_slot[3]),
      .busy_o           (stage_busy[BusyW-2:S2Slots+S3Slots])
  );

  vtm_qr_out_stage #(
      .MOD_MAX(MOD_MAX)
  ) u_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prev_load_ready_o(load_ready[3]),
      .prev_load_slot_o (load_slot[3]),
      .prev_load_valid_i(load_valid[3]),
      .prev_load_mat_i  (load_mat[3]),
      .prev_load_tags_i (load_tags[3]),
      .prev_load_meta_i (load_meta[3]),
      .prev_load_busy_i (load_busy[3]),
      .prev_fwd_i       (fwd[3]),
      .prev_done_valid_i(done_valid[3]),
      .prev_done_slot_i (done_slot[3]),
      .qr_dist_valid_o  (qr_dist_valid_o),
      .qr_dist_ready_i  (qr_dist_ready_i),
      .qr_dist_data_o   (qr_dist_data_o),
      .qr_rep_valid_o   (qr_rep_valid_o),
      .qr_rep_ready_i   (qr_rep_ready_i),
      .qr_rep_rec_o     (qr_rep_rec_o),
      .qr_rep_hdr_o     (qr_rep_hdr_o),
      .tile_out_o       (tile_out),
      .busy_o           (stage_busy[BusyW-1])
  );

endmodule
