// vtm_rep_rot2d: pipelined 2D CORDIC rotation processor of the rotation replay (Im passes, and
//   the Re pass whose vectoring is 2D).
// Function: one beat per cycle on (x, y) W words: the 16 micro-rotations with the beat's
//   direction bits, two per register stage (vtm_qr_mrot, shift 2k and 2k + 1 in stage k), gain
//   compensation by K2 (vtm_qr_csd, two stages), then, combinational from the compensation's
//   register, the output inverse coarse rotation (negate both words when the beat's coarse flag
//   is set) and saturation to W; the consumer registers the result. A beat with in_act_i low
//   passes through unchanged: no micro-rotation, the unity constant in place of K2, no
//   negation. No vectoring, no input coarse rotation, no direction registers: each beat brings
//   its bits, and each stage passes on only the bits of the stages after it. in_tag_i travels
//   beside the beat.
// Latency: REP_ROT2D_LAT (10) cycles from the input to the result; one beat per cycle, no stall.
// Handshakes: none; in_valid_i qualifies the beat.
module vtm_rep_rot2d
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter int unsigned TAG_W = 1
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
  localparam int unsigned CsdOutW = QR_ACC_W - QR_CSD_K2_P;
  // Constant 1 of the compensation trees: K2 (active beat), 0: unity (pass-through).
  localparam vtm_qr_csd_t [1:0] Consts = {QR_CSD_K2, REP_CSD_ONE};

  // Stage registers; index 0 is the input. Stage k keeps the direction bits of the stages from
  // k on (bit 0 the next micro-rotation's).
  logic      [Stages:0]                     ms_valid;
  logic      [Stages:0]                     ms_act;
  logic      [Stages:0]                     ms_coarse;
  logic      [Stages:0][CORDIC_2D_ITER-1:0] ms_dir;
  vtm_qr_c_t [Stages:0][               1:0] ms_v;
  logic      [Stages:0][         TAG_W-1:0] ms_tag;

  assign ms_valid[0]  = in_valid_i;
  assign ms_act[0]    = in_act_i;
  assign ms_coarse[0] = in_coarse_i;
  assign ms_dir[0]    = in_dir_i;
  assign ms_v[0][0]   = vtm_qr_c_t'(in_x_i);
  assign ms_v[0][1]   = vtm_qr_c_t'(in_y_i);
  assign ms_tag[0]    = in_tag_i;

  for (genvar k = 0; k < Stages; k++) begin : gen_ms
    vtm_qr_c_t [1:0] mid;
    vtm_qr_c_t [1:0] nxt;

    vtm_qr_mrot #(
        .LANES(2),
        .SHIFT(2 * k)
    ) u_mr0 (
        .op_2d_i(ms_act[k]),
        .op_h3_i(1'b0),
        .op_4d_i(1'b0),
        .dir_i  ({2'b00, ms_dir[k][0]}),
        .x_i    (ms_v[k]),
        .x_o    (mid)
    );

    vtm_qr_mrot #(
        .LANES(2),
        .SHIFT(2 * k + 1)
    ) u_mr1 (
        .op_2d_i(ms_act[k]),
        .op_h3_i(1'b0),
        .op_4d_i(1'b0),
        .dir_i  ({2'b00, ms_dir[k][1]}),
        .x_i    (mid),
        .x_o    (nxt)
    );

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
  logic                                 cx_valid;
  logic                                 cy_valid;
  logic signed [CsdOutW-1:0]            cx;
  logic signed [CsdOutW-1:0]            cy;
  logic        [        1:0]            cd_valid_q;
  logic        [        1:0]            cd_neg_q;
  logic        [        1:0][TAG_W-1:0] cd_tag_q;

  vtm_qr_csd #(
      .IN_W  (QR_C),
      .NSEL  (2),
      .CONSTS(Consts),
      .PC    (QR_CSD_K2_P),
      .SHIFT (QR_CSD_K2_P)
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
      .IN_W  (QR_C),
      .NSEL  (2),
      .CONSTS(Consts),
      .PC    (QR_CSD_K2_P),
      .SHIFT (QR_CSD_K2_P)
  ) u_csd_y (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ms_valid[Stages]),
      .in_x_i     (ms_v[Stages][1]),
      .sel_i      (ms_act[Stages]),
      .out_valid_o(cy_valid),
      .out_y_o    (cy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cd_valid_q <= '0;
    end else begin
      cd_valid_q <= {cd_valid_q[0], ms_valid[Stages]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (ms_valid[Stages]) begin
      cd_neg_q[0] <= ms_act[Stages] & ms_coarse[Stages];
      cd_tag_q[0] <= ms_tag[Stages];
    end
    if (cd_valid_q[0]) begin
      cd_neg_q[1] <= cd_neg_q[0];
      cd_tag_q[1] <= cd_tag_q[0];
    end
  end

  // Result: inverse coarse rotation (exact negation in the C word), saturation to W. The
  // compensated words fit C; the wider bits of the csd result are its sign extension.
  vtm_qr_c_t fin_x;
  vtm_qr_c_t fin_y;

  always_comb begin
    fin_x = vtm_qr_c_t'(cx);
    fin_y = vtm_qr_c_t'(cy);
    if (cd_neg_q[1]) begin
      fin_x = -fin_x;
      fin_y = -fin_y;
    end
  end

  assign out_valid_o = cx_valid;
  assign out_x_o     = qr_sat_w(fin_x);
  assign out_y_o     = qr_sat_w(fin_y);
  assign out_tag_o   = cd_tag_q[1];

  // cy_valid and cd_valid_q[1] equal cx_valid (both trees take every beat); the last stage's
  // direction bits are all consumed.
  logic unused_rot2d;
  assign unused_rot2d = ^{cy_valid, cd_valid_q[1], ms_dir[Stages], cx[CsdOutW-1:QR_C],
                          cy[CsdOutW-1:QR_C]};

endmodule
