// vtm_rep_msre: one register stage of a Re-pass rotation processor of the replay, one
//   micro-rotation on the real vector (x1 .. x(MAXM+1)) of one part.
// Function: by the beat's mode (vtm_rep_re_mode_e), stage N performs
//   - 4D (MAXM = 3 only): micro-rotation N of the 4D CORDIC, shift QR_4D_SHIFT[N], r_k =
//     rs(x_k, i): x1' = x1 + s1 r2 + s2 r3 + s3 r4, x2' = x2 - s1 r1 - s3 r3 + s2 r4,
//     x3' = x3 - s2 r1 + s3 r2 - s1 r4, x4' = x4 - s3 r1 - s2 r2 + s1 r3;
//   - Householder 3D: micro-rotation n = rep_re_step(MAXM, N) (i = n + 1), a_k = rs(x_k, n),
//     b_k = rs(x_k, 2n + 1): x1' = x1 - b1 + s1 a2 + s2 a3, x2' = x2 - s1 a1 - s1 s2 b3,
//     x3' = x3 - s2 a1 - s1 s2 b2;
//   - 2D: micro-rotation n (n < 16): x1' = x1 + s1 a2, x2' = x2 - s1 a1;
//   and passes every other word (and every word of a stage with no micro-rotation in the mode,
//   or of mode REP_RE_NONE) through unchanged. s_k = 1 - 2 d[k-1] with d = in_dir_i[0], the
//   stage's direction bits (the record's bits already in stage order); the later stages' bits
//   leave shifted down by one stage. Each output is one four-operand sum (two carry-save levels,
//   one carry-propagate add); the mode selects the terms.
// Latency: 1 cycle. Handshakes: none (the pipeline never stalls).
module vtm_rep_msre
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter  int unsigned MAXM   = 3,
    parameter  int unsigned N      = 0,
    parameter  int unsigned TAG_W  = 1,
    localparam int unsigned Lanes  = MAXM + 1,
    localparam int unsigned Stages = rep_re_stages(MAXM)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Beat in
    input  logic                                    in_valid_i,
    input  vtm_rep_re_mode_e                        in_mode_i,
    input  logic             [Stages-1:0][MAXM-1:0] in_dir_i,
    input  vtm_qr_c_t        [ Lanes-1:0]           in_x_i,
    input  logic             [ TAG_W-1:0]           in_tag_i,
    // Beat out, registered
    output logic                                    out_valid_o,
    output vtm_rep_re_mode_e                        out_mode_o,
    output logic             [Stages-1:0][MAXM-1:0] out_dir_o,
    output vtm_qr_c_t        [ Lanes-1:0]           out_x_o,
    output logic             [ TAG_W-1:0]           out_tag_o
);

  localparam int Step = rep_re_step(MAXM, N);
  localparam int unsigned StepU = (Step >= 0) ? unsigned'(Step) : 0;
  localparam int unsigned ShiftA = StepU;
  localparam int unsigned ShiftB = 2 * StepU + 1;
  localparam bit HasH3 = (Step >= 0);
  localparam bit Has2d = (Step >= 0) && (Step < int'(CORDIC_2D_ITER));

  if ((MAXM < 2) || (MAXM > 3)) begin : gen_maxm_check
    $error("vtm_rep_msre: MAXM must be 2 or 3 (MAXM = 1 uses vtm_rep_rot2d)");
  end
  if (N >= Stages) begin : gen_n_check
    $error("vtm_rep_msre: N must be below the processor's stage count");
  end

  logic         [ MAXM-1:0]      d;
  logic                          d12;
  vtm_qr_term_t [Lanes-1:0][2:0] t4d;
  vtm_qr_term_t [Lanes-1:0][2:0] th3;
  vtm_qr_term_t [Lanes-1:0][2:0] t2d;
  vtm_qr_term_t [Lanes-1:0][2:0] t;
  vtm_qr_c_t    [Lanes-1:0]      x_next;

  assign d   = in_dir_i[0];
  assign d12 = d[0] ^ d[1];

  // 4D terms: t[k][.] are the three terms of output k.
  if (MAXM == 3) begin : gen_4d
    localparam int unsigned Shift4 = QR_4D_SHIFT[N];
    always_comb begin
      t4d       = '0;
      t4d[0][0] = qr_term(in_x_i[1], Shift4, d[0]);
      t4d[0][1] = qr_term(in_x_i[2], Shift4, d[1]);
      t4d[0][2] = qr_term(in_x_i[3], Shift4, d[2]);
      t4d[1][0] = qr_term(in_x_i[0], Shift4, ~d[0]);
      t4d[1][1] = qr_term(in_x_i[2], Shift4, ~d[2]);
      t4d[1][2] = qr_term(in_x_i[3], Shift4, d[1]);
      t4d[2][0] = qr_term(in_x_i[0], Shift4, ~d[1]);
      t4d[2][1] = qr_term(in_x_i[1], Shift4, d[2]);
      t4d[2][2] = qr_term(in_x_i[3], Shift4, ~d[0]);
      t4d[3][0] = qr_term(in_x_i[0], Shift4, ~d[2]);
      t4d[3][1] = qr_term(in_x_i[1], Shift4, ~d[1]);
      t4d[3][2] = qr_term(in_x_i[2], Shift4, d[0]);
    end
  end else begin : gen_no_4d
    assign t4d = '0;
  end

  // Householder 3D terms (lanes 0 .. 2) and 2D terms (lanes 0, 1).
  always_comb begin
    th3 = '0;
    t2d = '0;
    if (HasH3) begin
      th3[0][0] = qr_term(in_x_i[1], ShiftA, d[0]);
      th3[0][1] = qr_term(in_x_i[2], ShiftA, d[1]);
      th3[0][2] = qr_term(in_x_i[0], ShiftB, 1'b1);
      th3[1][0] = qr_term(in_x_i[0], ShiftA, ~d[0]);
      th3[1][1] = qr_term(in_x_i[2], ShiftB, ~d12);
      th3[2][0] = qr_term(in_x_i[0], ShiftA, ~d[1]);
      th3[2][1] = qr_term(in_x_i[1], ShiftB, ~d12);
    end
    if (Has2d) begin
      t2d[0][0] = qr_term(in_x_i[1], ShiftA, d[0]);
      t2d[1][0] = qr_term(in_x_i[0], ShiftA, ~d[0]);
    end
  end

  always_comb begin
    case (in_mode_i)
      REP_RE_4D:   t = t4d;
      REP_RE_H3:   t = th3;
      REP_RE_2D:   t = t2d;
      REP_RE_NONE: t = '0;
      default:     t = '0;
    endcase
    for (int unsigned k = 0; k < Lanes; k++) begin
      x_next[k] = qr_sum4(in_x_i[k], t[k][0], t[k][1], t[k][2]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      out_mode_o <= in_mode_i;
      out_dir_o  <= in_dir_i >> MAXM;
      out_x_o    <= x_next;
      out_tag_o  <= in_tag_i;
    end
  end

endmodule
