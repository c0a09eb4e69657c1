// vtm_qr_engine: QR decomposition of one NR x NT H per tile by CORDIC Givens rotations, with the
//   tile's y vectors rotated alongside (z = Q^H y), R scaled by the constellation constant.
// Function: the hybrid scheme of Thesis "VLSI Implementation of Digital Signal Processing
//   Algorithms for MIMO Detection and Channel Pre-Processing", sections 5.4 to 5.6, bit-true to
//   the specification chapter "QR decomposition by CORDIC". Input controller and S1 (2D
//   processor, IM 0 as the elements stream in), S2 (4D/2D configurable processor: RE 0 of
//   NR = 4, IM 1), S3 (Householder 3D: the RE pass with three rows), S4 (2D: the rest), output
//   controller (normalisation, vectors, direction record), global controller (admission). The
//   register bank is shared: a tile keeps one bank slot from its first element until the output
//   controller has converted it, and the stages hand each other its index; each bank slot has a
//   read port (one column, and the tag check of the operation that reads it) used by the stage
//   or output controller holding its tile; each compute stage has its operand multiplexers and
//   stage controller; a tile moves on when its stage has issued its operations, its last results
//   following it into the same slot.
// Latency: 177 cycles for 4 x 4 with four y from the first element taken to the first vector
//   valid, in an idle engine (make run-tb_qr_perf); fewer passes and less latency for smaller
//   NT. Interval: at most 40 cycles for a 4 x 4 tile with four y (make run-tb_qr_perf).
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

  localparam int unsigned BankSlots = QR_BANK_SLOTS;
  localparam int unsigned S2Slots = 4;
  localparam int unsigned S3Slots = 2;
  localparam int unsigned S4Slots = 2;
  localparam int unsigned BusyW = S2Slots + S3Slots + S4Slots + 1;
  localparam int unsigned RdyReqs = S2Slots + S3Slots + S4Slots + 1;
  localparam int unsigned S3Req = S2Slots;
  localparam int unsigned S4Req = S2Slots + S3Slots;
  localparam int unsigned OutReq = S2Slots + S3Slots + S4Slots;
  // Processor lanes of each requester's stage: S2 4D 4, S3 Householder 3D 3, S4 2D 2; the
  // output controller reads whole columns and uses none of the port's checks.
  localparam int unsigned RdyLanes[RdyReqs] = '{4, 4, 4, 4, 3, 3, 2, 2, 2};
  // Tiles admitted at once, counted from the first element taken to the first vector taken: the
  // 40-cycle interval at the 4 x 4 latency (200 / 40). A tile holds a bank slot from its first
  // element until the output controller has converted it and S4 has written its last result;
  // its first vector needs the conversion, so only a tile whose first vector left while S4 was
  // still writing rows at and below NT (NR > NT) holds a slot beyond the count: the input
  // controller then waits for a free slot for those few cycles.
  localparam int unsigned TilesMax = 5;
  // Admission backlog: the operations a compute stage may still owe admitted tiles when a new
  // one is admitted, one interval's worth of issue cycles.
  localparam int unsigned BacklogMax = 100;

  if ((MOD_MAX != MOD_QAM256) && (MOD_MAX != MOD_QAM64)) begin : gen_mod_check
    $error("vtm_qr_engine: MOD_MAX must be MOD_QAM256 or MOD_QAM64");
  end
  if ((S2Slots != 4) || (S3Slots != 2) || (S4Slots != 2)) begin : gen_rdy_check
    $error("vtm_qr_engine: RdyLanes is written for 4, 2 and 2 stage slots and the output");
  end
  if ((NT_MAX != 4) || (NR_MAX != 4) || (Y_PER_TILE != 4)) begin : gen_size_check
    $error("vtm_qr_engine: the pass table and stage mapping are written for 4 x 4, four y");
  end
  // The RE pass's direction set shares index 0 with IM row 0 (QR_SET_RE), and the Householder 3D
  // processor keeps one set per slot: IM 0 must run only in S1 and S3 run no IM pass.
  for (genvar j = 0; j < NT_MAX; j++) begin : gen_set_check
    if (((j == 0) && (qr_pass_in_stage(
            0, QR_S2
        ) || qr_pass_in_stage(
            0, QR_S3
        ) || qr_pass_in_stage(
            0, QR_S4
        ))) || qr_pass_in_stage(
            2 * j, QR_S3
        )) begin : gen_err
      $error("vtm_qr_engine: the pass table breaks the direction set assignment");
    end
  end
  if (BankSlots < TilesMax) begin : gen_slots_check
    $error("vtm_qr_engine: the register bank needs TilesMax slots");
  end

  // Links between neighbouring stages: k = 0 is S1 -> S2, 1 S2 -> S3, 2 S3 -> S4, 3 S4 -> out.
  logic          [           3:0]                                   load_ready;
  logic          [           3:0]                                   load_valid;
  logic          [           3:0][QR_SLOT_W-1:0]                    load_slot;
  vtm_tile_hdr_t [           3:0]                                   load_hdr;
  logic          [           3:0]                                   load_busy;
  logic          [           3:0]                                   done_valid;
  logic          [           3:0][QR_SLOT_W-1:0]                    done_slot;
  // Register bank
  logic                                                             bank_free_any;
  logic          [ QR_SLOT_W-1:0]                                   bank_free_slot;
  logic                                                             bank_claim_valid;
  vtm_qr_meta_t                                                     bank_claim_meta;
  logic                                                             bank_release_valid;
  logic          [ QR_SLOT_W-1:0]                                   bank_release_slot;
  vtm_qr_wr_t    [QR_WRITERS-1:0]                                   bank_wr;
  vtm_qr_mat_t   [ BankSlots-1:0]                                   bank_mat;
  vtm_qr_tags_t  [ BankSlots-1:0]                                   bank_tags;
  vtm_qr_meta_t  [ BankSlots-1:0]                                   bank_meta;
  logic          [ BankSlots-1:0]                                   bank_busy;
  // Bank read ports: requesters are the stage slots, S2 0 .. 3, S3 4 .. 5, S4 6 .. 7, and the
  // output controller, 8
  logic          [   RdyReqs-1:0]                                   rdy_valid;
  logic          [   RdyReqs-1:0][BankSlots-1:0]                    rdy_slot;
  vtm_qr_op_t    [   RdyReqs-1:0]                                   rdy_op;
  logic          [   RdyReqs-1:0]                                   rdy_ok;
  vtm_qr_cw_t    [ BankSlots-1:0][   NR_MAX-1:0]                    rd_col;
  logic          [ BankSlots-1:0][   NR_MAX-1:0][1:0][QR_TAG_W-1:0] rd_tags;
  // Global control
  logic          [     BusyW-1:0]                                   stage_busy;
  logic          [           2:0]                                   stage_issue;
  logic                                                             admit;
  logic                                                             unused_busy;
  logic                                                             tile_out;

  vtm_qr_global_ctrl #(
      .STAGE_SLOTS(BusyW),
      .TILES_MAX  (TilesMax),
      .BACKLOG_MAX(BacklogMax)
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
      .stage_issue_i  (stage_issue),
      .stage_busy_i   (stage_busy),
      .admit_o        (admit),
      .busy_o         (unused_busy)
  );

  vtm_qr_bank #(
      .SLOTS(BankSlots)
  ) u_bank (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_any_o     (bank_free_any),
      .free_slot_o    (bank_free_slot),
      .claim_valid_i  (bank_claim_valid),
      .claim_meta_i   (bank_claim_meta),
      .release_valid_i(bank_release_valid),
      .release_slot_i (bank_release_slot),
      .wr_i           (bank_wr),
      .mat_o          (bank_mat),
      .tags_o         (bank_tags),
      .meta_o         (bank_meta),
      .busy_o         (bank_busy)
  );

  vtm_qr_bank_rd #(
      .REQS      (RdyReqs),
      .BANK_SLOTS(BankSlots),
      .LANES     (RdyLanes)
  ) u_bank_rd (
      .req_valid_i(rdy_valid),
      .req_slot_i (rdy_slot),
      .req_op_i   (rdy_op),
      .bank_mat_i (bank_mat),
      .bank_tags_i(bank_tags),
      .req_ok_o   (rdy_ok),
      .col_o      (rd_col),
      .col_tags_o (rd_tags)
  );

  vtm_qr_in_stage #(
      .BANK_SLOTS(BankSlots)
  ) u_s1 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tb_qr_valid_i     (tb_qr_valid_i),
      .tb_qr_ready_o     (tb_qr_ready_o),
      .tb_qr_data_i      (tb_qr_data_i),
      .admit_i           (admit),
      .bank_free_any_i   (bank_free_any),
      .bank_free_slot_i  (bank_free_slot),
      .bank_claim_valid_o(bank_claim_valid),
      .bank_claim_meta_o (bank_claim_meta),
      .bank_wr_o         (bank_wr[0]),
      .s2_load_ready_i   (load_ready[0]),
      .s2_load_valid_o   (load_valid[0]),
      .s2_load_slot_o    (load_slot[0]),
      .s2_load_hdr_o     (load_hdr[0]),
      .s2_load_busy_o    (load_busy[0]),
      .s2_done_valid_o   (done_valid[0]),
      .s2_done_slot_o    (done_slot[0])
  );

  vtm_qr_stage #(
      .STAGE     (QR_S2),
      .SLOTS     (S2Slots),
      .BANK_SLOTS(BankSlots)
  ) u_s2 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prev_load_ready_o(load_ready[0]),
      .prev_load_valid_i(load_valid[0]),
      .prev_load_slot_i (load_slot[0]),
      .prev_load_hdr_i  (load_hdr[0]),
      .prev_load_busy_i (load_busy[0]),
      .prev_done_valid_i(done_valid[0]),
      .prev_done_slot_i (done_slot[0]),
      .next_load_ready_i(load_ready[1]),
      .next_load_valid_o(load_valid[1]),
      .next_load_slot_o (load_slot[1]),
      .next_load_hdr_o  (load_hdr[1]),
      .next_load_busy_o (load_busy[1]),
      .next_done_valid_o(done_valid[1]),
      .next_done_slot_o (done_slot[1]),
      .rdy_valid_o      (rdy_valid[S2Slots-1:0]),
      .rdy_slot_o       (rdy_slot[S2Slots-1:0]),
      .rdy_op_o         (rdy_op[S2Slots-1:0]),
      .rdy_ok_i         (rdy_ok[S2Slots-1:0]),
      .rd_col_i         (rd_col),
      .bank_meta_i      (bank_meta),
      .bank_wr_o        (bank_wr[1]),
      .busy_o           (stage_busy[S2Slots-1:0]),
      .issue_o          (stage_issue[0])
  );

  vtm_qr_stage #(
      .STAGE     (QR_S3),
      .SLOTS     (S3Slots),
      .BANK_SLOTS(BankSlots)
  ) u_s3 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prev_load_ready_o(load_ready[1]),
      .prev_load_valid_i(load_valid[1]),
      .prev_load_slot_i (load_slot[1]),
      .prev_load_hdr_i  (load_hdr[1]),
      .prev_load_busy_i (load_busy[1]),
      .prev_done_valid_i(done_valid[1]),
      .prev_done_slot_i (done_slot[1]),
      .next_load_ready_i(load_ready[2]),
      .next_load_valid_o(load_valid[2]),
      .next_load_slot_o (load_slot[2]),
      .next_load_hdr_o  (load_hdr[2]),
      .next_load_busy_o (load_busy[2]),
      .next_done_valid_o(done_valid[2]),
      .next_done_slot_o (done_slot[2]),
      .rdy_valid_o      (rdy_valid[S4Req-1:S3Req]),
      .rdy_slot_o       (rdy_slot[S4Req-1:S3Req]),
      .rdy_op_o         (rdy_op[S4Req-1:S3Req]),
      .rdy_ok_i         (rdy_ok[S4Req-1:S3Req]),
      .rd_col_i         (rd_col),
      .bank_meta_i      (bank_meta),
      .bank_wr_o        (bank_wr[2]),
      .busy_o           (stage_busy[S2Slots+S3Slots-1:S2Slots]),
      .issue_o          (stage_issue[1])
  );

  vtm_qr_stage #(
      .STAGE     (QR_S4),
      .SLOTS     (S4Slots),
      .BANK_SLOTS(BankSlots)
  ) u_s4 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .prev_load_ready_o(load_ready[2]),
      .prev_load_valid_i(load_valid[2]),
      .prev_load_slot_i (load_slot[2]),
      .prev_load_hdr_i  (load_hdr[2]),
      .prev_load_busy_i (load_busy[2]),
      .prev_done_valid_i(done_valid[2]),
      .prev_done_slot_i (done_slot[2]),
      .next_load_ready_i(load_ready[3]),
      .next_load_valid_o(load_valid[3]),
      .next_load_slot_o (load_slot[3]),
      .next_load_hdr_o  (load_hdr[3]),
      .next_load_busy_o (load_busy[3]),
      .next_done_valid_o(done_valid[3]),
      .next_done_slot_o (done_slot[3]),
      .rdy_valid_o      (rdy_valid[OutReq-1:S4Req]),
      .rdy_slot_o       (rdy_slot[OutReq-1:S4Req]),
      .rdy_op_o         (rdy_op[OutReq-1:S4Req]),
      .rdy_ok_i         (rdy_ok[OutReq-1:S4Req]),
      .rd_col_i         (rd_col),
      .bank_meta_i      (bank_meta),
      .bank_wr_o        (bank_wr[3]),
      .busy_o           (stage_busy[BusyW-2:S2Slots+S3Slots]),
      .issue_o          (stage_issue[2])
  );

  vtm_qr_out_stage #(
      .MOD_MAX   (MOD_MAX),
      .BANK_SLOTS(BankSlots)
  ) u_out (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .prev_load_ready_o   (load_ready[3]),
      .prev_load_valid_i   (load_valid[3]),
      .prev_load_slot_i    (load_slot[3]),
      .prev_load_hdr_i     (load_hdr[3]),
      .prev_load_busy_i    (load_busy[3]),
      .prev_done_valid_i   (done_valid[3]),
      .prev_done_slot_i    (done_slot[3]),
      .rd_valid_o          (rdy_valid[OutReq]),
      .rd_slot_o           (rdy_slot[OutReq]),
      .rd_op_o             (rdy_op[OutReq]),
      .rd_col_i            (rd_col),
      .rd_tags_i           (rd_tags),
      .bank_meta_i         (bank_meta),
      .bank_release_valid_o(bank_release_valid),
      .bank_release_slot_o (bank_release_slot),
      .qr_dist_valid_o     (qr_dist_valid_o),
      .qr_dist_ready_i     (qr_dist_ready_i),
      .qr_dist_data_o      (qr_dist_data_o),
      .qr_rep_valid_o      (qr_rep_valid_o),
      .qr_rep_ready_i      (qr_rep_ready_i),
      .qr_rep_rec_o        (qr_rep_rec_o),
      .qr_rep_hdr_o        (qr_rep_hdr_o),
      .tile_out_o          (tile_out),
      .busy_o              (stage_busy[BusyW-1])
  );

  // The output controller checks the finality of its words itself.
  logic unused_bank_busy;
  assign unused_bank_busy = ^{bank_busy, rdy_ok[OutReq]};

endmodule
