// vtm_rep_rot2d: pipelined 2D CORDIC rotation processor of the rotation replay (Im passes, and
//   the Re pass whose vectoring is 2D).
// Function: one beat per cycle on (x, y) W words, inside on REP_C2D-bit words (the 2D operation
//   never exceeds Q7.15: specification, "Number formats"): the 16 micro-rotations with the
//   beat's direction bits, two per register stage (vtm_qr_mrot, shift 2k and 2k + 1 in stage
//   k), gain compensation by K2 (vtm_qr_csd, one stage), then, combinational from the
//   compensation's register, the output inverse coarse rotation (negate both words when the
//   beat's coarse flag is set) and saturation to W; the consumer registers the result. With
//   IDLE, a beat with in_act_i low passes through unchanged: no micro-rotation, the unity
//   constant in place of K2, no negation. Without IDLE every beat is rotated (for passes whose
//   untouched rows are never used: rows at and above nr, and the rows of a pass the size lacks,
//   which are all at and above nt); in_act_i is then unused. No vectoring, no input coarse
//   rotation, no direction registers: each beat brings its bits, and each stage passes on only
//   the bits of the stages after it. in_tag_i travels beside the beat.
// Latency: REP_ROT2D_LAT (9) cycles from the input to the result; one beat per cycle, no stall.
// Handshakes: none; in_valid_i qualifies the beat.
module vtm_rep_rot2d
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter int unsigned TAG_W = 1,
    parameter bit          IDLE  = 1'b1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Beat in
    input  logic                           in_valid_i,
    input  logic                           in_act_i,
    input  logic                           in_coarse_i,
    input  logic      [CORDIC_2D_ITER-1:0] in_dir_i,
    input  vtm_qr_w_t                      in_x_i,
    input  vtm_qr_w_t                      in_y_i,
    input  logic      [         TAG_W-1:0] in_tag_i,
    // Result, combinational from the last register
    output logic                           out_valid_o,
    output vtm_qr_w_t                      out_x_o,
    output vtm_qr_w_t                      out_y_o,
    output logic      [         TAG_W-1:0] out_tag_o
);

  localparam int unsigned Stages = CORDIC_2D_ITER / 2;
  localparam int unsigned Cw = REP_C2D;
  localparam int unsigned NSel = IDLE ? 2 : 1;
  // Constant 1 of the compensation trees: K2 (active beat), 0: unity (pass-through); K2 alone
  // without IDLE.
  localparam vtm_qr_csd_t [1:0] Consts = {QR_CSD_K2, REP_CSD_ONE};
  localparam vtm_qr_csd_t [NSel-1:0] CsdConsts = Consts[1-:NSel];

  typedef logic signed [Cw-1:0] word_t;

  // Stage registers; index 0 is the input. Stage k keeps the direction bits of the stages from
  // k on (bit 0 the next micro-rotation's).
  logic  [Stages:0]                     ms_valid;
  logic  [Stages:0]                     ms_act;
  logic  [Stages:0]                     ms_coarse;
  logic  [Stages:0][CORDIC_2D_ITER-1:0] ms_dir;
  word_t [Stages:0][               1:0] ms_v;
  logic  [Stages:0][         TAG_W-1:0] ms_tag;

  assign ms_valid[0]  = in_valid_i;
  assign ms_act[0]    = IDLE ? in_act_i : 1'b1;
  assign ms_coarse[0] = in_coarse_i;
  assign ms_dir[0]    = in_dir_i;
  assign ms_v[0][0]   = word_t'(in_x_i);
  assign ms_v[0][1]   = word_t'(in_y_i);
  assign ms_tag[0]    = in_tag_i;

  for (genvar k = 0; k < Stages; k++) begin : gen_ms
    word_t [1:0] mid;
    word_t [1:0] nxt;

    logic [1:0][2:0] unused_dir;

    // Rotation only (no vectoring); without IDLE every beat is a 2D rotation.
    vtm_qr_mrot #(
        .LANES  (2),
        .SHIFT  (2 * k),
        .CW     (Cw),
        .IN_NONE(IDLE),
        .IN_H3  (1'b0),
        .IN_4D  (1'b0),
        .ADD_BK (1'b1)
    ) u_mr0 (
        .op_2d_i(IDLE ? ms_act[k] : 1'b1),
        .op_h3_i(1'b0),
        .op_4d_i(1'b0),
        .vec_i  (1'b0),
        .dir_i  ({2'b00, ms_dir[k][0]}),
        .dir_o  (unused_dir[0]),
        .x_i    (ms_v[k]),
        .x_o    (mid)
    );

    vtm_qr_mrot #(
        .LANES  (2),
        .SHIFT  (2 * k + 1),
        .CW     (Cw),
        .IN_NONE(IDLE),
        .IN_H3  (1'b0),
        .IN_4D  (1'b0),
        .ADD_BK (1'b1)
    ) u_mr1 (
        .op_2d_i(IDLE ? ms_act[k] : 1'b1),
        .op_h3_i(1'b0),
        .op_4d_i(1'b0),
        .vec_i  (1'b0),
        .dir_i  ({2'b00, ms_dir[k][1]}),
        .dir_o  (unused_dir[1]),
        .x_i    (mid),
        .x_o    (nxt)
    );

    logic unused_ms_dir;
    assign unused_ms_dir = ^unused_dir;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ms_valid[k+1] <= 1'b0;
      end else begin
        ms_valid[k+1] <= ms_valid[k];
      end
    end

    always_ff @(posedge clk_i) begin
      if (ms_valid[k]) begin
        ms_act[k+1]    <= ms_act[k];
        ms_coarse[k+1] <= ms_coarse[k];
        ms_dir[k+1]    <= ms_dir[k] >> 2;
        ms_v[k+1]      <= nxt;
        ms_tag[k+1]    <= ms_tag[k];
      end
    end
  end

  // Gain compensation of both words; the beat's negation flag and tag travel beside it.
  logic              cx_valid;
  logic              cy_valid;
  word_t             cx;
  word_t             cy;
  logic              cd_neg_q;
  logic  [TAG_W-1:0] cd_tag_q;

  vtm_qr_csd #(
      .IN_W  (Cw),
      .NSEL  (NSel),
      .CONSTS(CsdConsts),
      .PC    (QR_CSD_K2_P),
      .SHIFT (QR_CSD_K2_P),
      .LAT   (1),
      .ACC_W (Cw + QR_CSD_K2_P),
      .ADD_BK(1'b1)
  ) u_csd_x (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ms_valid[Stages]),
      .in_x_i     (ms_v[Stages][0]),
      .sel_i      (ms_act[Stages]),
      .out_valid_o(cx_valid),
      .out_y_o    (cx)
  );

  vtm_qr_csd #(
      .IN_W  (Cw),
      .NSEL  (NSel),
      .CONSTS(CsdConsts),
      .PC    (QR_CSD_K2_P),
      .SHIFT (QR_CSD_K2_P),
      .LAT   (1),
      .ACC_W (Cw + QR_CSD_K2_P),
      .ADD_BK(1'b1)
  ) u_csd_y (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ms_valid[Stages]),
      .in_x_i     (ms_v[Stages][1]),
      .sel_i      (ms_act[Stages]),
      .out_valid_o(cy_valid),
      .out_y_o    (cy)
  );

  always_ff @(posedge clk_i) begin
    if (ms_valid[Stages]) begin
      cd_neg_q <= ms_act[Stages] & ms_coarse[Stages];
      cd_tag_q <= ms_tag[Stages];
    end
  end

  // Result: inverse coarse rotation (exact negation: the compensated words are below 2^6 in
  // magnitude), saturation to W.
  logic  [Cw-1:0] neg_mask;
  logic  [Cw-1:0] fin_xu;
  logic  [Cw-1:0] fin_yu;
  word_t          fin_x;
  word_t          fin_y;
  logic  [   1:0] unused_neg_co;

  assign neg_mask = {Cw{cd_neg_q}};

  // -v = ~v + 1: the words inverted by the flag, the flag as carry-in.
  vtm_qr_add #(
      .W(Cw)
  ) u_neg_x (
      .a_i  (unsigned'(cx) ^ neg_mask),
      .b_i  ('0),
      .cin_i(cd_neg_q),
      .s_o  (fin_xu),
      .co_o (unused_neg_co[0])
  );

  vtm_qr_add #(
      .W(Cw)
  ) u_neg_y (
      .a_i  (unsigned'(cy) ^ neg_mask),
      .b_i  ('0),
      .cin_i(cd_neg_q),
      .s_o  (fin_yu),
      .co_o (unused_neg_co[1])
  );

  assign out_valid_o = cx_valid;
  assign fin_x       = signed'(fin_xu);
  assign fin_y       = signed'(fin_yu);

  assign out_x_o     = qr_sat_w(vtm_qr_c_t'(fin_x));
  assign out_y_o     = qr_sat_w(vtm_qr_c_t'(fin_y));
  assign out_tag_o   = cd_tag_q;

  // cy_valid equals cx_valid (both trees take every beat); the last stage's
  // direction bits are all consumed; in_act_i is unused without IDLE.
  logic unused_rot2d;
  assign unused_rot2d = ^{cy_valid, ms_dir[Stages], in_act_i, unused_neg_co};

endmodule
