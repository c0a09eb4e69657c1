// vtm_qr_proc4d: pipelined 4D/2D configurable CORDIC processor (stage S2).
// Function: one operation per cycle. RE operations (4D): the real vector (x1, x2, x3, x4) of
//   one column part, 23 micro-rotations of one per register stage (vtm_qr_ms4d), gain
//   compensation by K4. IM operations (2D mode): (x1, x2) = (Re, Im) of one complex element,
//   the input coarse rotation for a vectoring, the 16 2D micro-rotations on the 4D stages
//   holding shifts 0 .. 15 (the others pass through), compensation by K2, the output inverse
//   coarse rotation for a rotation. Every output is saturated to W; vectorings keep only x1.
//   Both constants share one canonical-signed-digit tree per lane (vtm_qr_csd, aligned to
//   2^-19).
// Latency: 26 register stages (operand register, coarse rotation, 23 micro-rotation, 1
//   compensation); the output inverse coarse rotation and saturation feed the register bank,
//   written at the end of the 26th cycle after issue. One operation per cycle, no stall.
// Handshakes: none; in_valid_i qualifies the operation.
module vtm_qr_proc4d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 3
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Operation and operands
    input  logic                 in_valid_i,
    input  vtm_qr_op_t           in_op_i,
    input  vtm_qr_w_t      [3:0] in_x_i,
    // Result
    output logic                 out_valid_o,
    output vtm_qr_op_t           out_op_o,
    output vtm_qr_w_t      [3:0] out_x_o,
    output vtm_qr_re_dir_t       out_dir_o
);

  // Micro-rotations per register stage (two chained four-operand sums miss the 2 ns clock),
  // and the register stages they take.
  localparam int unsigned PerStage = 1;
  localparam int unsigned Stages = (CORDIC_4D_ITER + PerStage - 1) / PerStage;
  localparam int unsigned Pc = QR_CSD_K4_P;
  localparam int unsigned CsdOutW = QR_ACC_W - Pc;

  typedef logic signed [CsdOutW-1:0] csd_out_t;

  // Operand register: the operands leave the register bank's multiplexers (a long path from the
  // issue arbitration) and are registered before the coarse rotation's negation.
  logic             pi_valid_q;
  vtm_qr_op_t       pi_op_q;
  vtm_qr_w_t  [3:0] pi_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pi_valid_q <= 1'b0;
    end else begin
      pi_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      pi_op_q <= in_op_i;
      pi_x_q  <= in_x_i;
    end
  end

  // Input stage: W to C and the coarse rotation of an IM vectoring.
  logic             p0_valid_q;
  vtm_qr_op_t       p0_op_q;
  vtm_qr_c_t  [3:0] p0_x_q;
  vtm_qr_op_t       p0_op_d;
  vtm_qr_c_t  [3:0] p0_x_d;

  always_comb begin
    p0_op_d        = pi_op_q;
    p0_op_d.coarse = 1'b0;
    for (int unsigned k = 0; k < 4; k++) begin
      p0_x_d[k] = vtm_qr_c_t'(pi_x_q[k]);
    end
    if ((pi_op_q.kind == QR_OP_IM) && pi_op_q.vec && pi_x_q[0][QR_W-1]) begin
      p0_op_d.coarse = 1'b1;
      p0_x_d[0]      = -p0_x_d[0];
      p0_x_d[1]      = -p0_x_d[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= pi_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pi_valid_q) begin
      p0_op_q <= p0_op_d;
      p0_x_q  <= p0_x_d;
    end
  end

  // Micro-rotation stages.
  logic       [          Stages:0]      ms_valid;
  vtm_qr_op_t [          Stages:0]      ms_op;
  vtm_qr_c_t  [          Stages:0][3:0] ms_x;
  // Stored directions of the leaving operation's slot (and IM row), per micro-rotation.
  logic       [CORDIC_4D_ITER-1:0][2:0] rd_re;
  logic       [CORDIC_4D_ITER-1:0]      rd_im;
  vtm_qr_op_t                           fin_op;

  assign ms_valid[0] = p0_valid_q;
  assign ms_op[0]    = p0_op_q;
  assign ms_x[0]     = p0_x_q;

  for (genvar k = 0; k < Stages; k++) begin : gen_ms
    localparam int unsigned First = PerStage * k;
    localparam int unsigned Count = (CORDIC_4D_ITER - First < PerStage) ? CORDIC_4D_ITER - First
                                                                       : PerStage;
    vtm_qr_ms4d #(
        .SLOTS(SLOTS),
        .N    (First),
        .COUNT(Count)
    ) u_ms (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ms_valid[k]),
        .in_op_i    (ms_op[k]),
        .in_x_i     (ms_x[k]),
        .out_valid_o(ms_valid[k+1]),
        .out_op_o   (ms_op[k+1]),
        .out_x_o    (ms_x[k+1]),
        .rd_slot_i  (fin_op.slot),
        .rd_set_i   (fin_op.set),
        .rd_re_o    (rd_re[First+:Count]),
        .rd_im_o    (rd_im[First+:Count])
    );
  end

  // Gain compensation: K2 (IM) or K4 (RE) on lanes 0 and 1, K4 on lanes 2 and 3.
  logic             csd_sel;
  logic       [3:0] c_valid;
  csd_out_t   [3:0] c_y;
  vtm_qr_op_t       cd_op_q;

  assign csd_sel = (ms_op[Stages].kind == QR_OP_RE);

  for (genvar k = 0; k < 4; k++) begin : gen_csd
    logic lane_valid;
    // A vectoring keeps x1 only; an IM operation uses lanes 0 and 1 only.
    assign lane_valid = ms_valid[Stages] && ((k == 0) || (!ms_op[Stages].vec
                        && ((k < 2) || (ms_op[Stages].kind == QR_OP_RE))));
    if (k < 2) begin : gen_two
      vtm_qr_csd #(
          .IN_W  (QR_C),
          .NSEL  (2),
          .CONSTS({QR_CSD_K4, QR_CSD_K2}),
          .PC    (Pc),
          .SHIFT (Pc),
          .LAT   (1)
      ) u_csd (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (lane_valid),
          .in_x_i     (ms_x[Stages][k]),
          .sel_i      (csd_sel),
          .out_valid_o(c_valid[k]),
          .out_y_o    (c_y[k])
      );
    end else begin : gen_one
      vtm_qr_csd #(
          .IN_W  (QR_C),
          .NSEL  (1),
          .CONSTS(QR_CSD_K4),
          .PC    (Pc),
          .SHIFT (Pc),
          .LAT   (1)
      ) u_csd (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (lane_valid),
          .in_x_i     (ms_x[Stages][k]),
          .sel_i      (1'b0),
          .out_valid_o(c_valid[k]),
          .out_y_o    (c_y[k])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (ms_valid[Stages]) begin
      cd_op_q <= ms_op[Stages];
    end
  end

  // Output stage.
  logic           [SLOTS-1:0][QR_SETS-1:0] coarse_q;
  logic                                    fin_neg;
  vtm_qr_w_t      [      3:0]              fin_x;
  vtm_qr_re_dir_t                          fin_dir;

  assign fin_op = cd_op_q;

  always_comb begin
    fin_neg = (fin_op.kind == QR_OP_IM) && !fin_op.vec && coarse_q[fin_op.slot][fin_op.set];
    for (int unsigned k = 0; k < 4; k++) begin
      vtm_qr_c_t v;
      v = vtm_qr_c_t'(c_y[k]);
      if (fin_neg) begin
        v = -v;
      end
      fin_x[k] = qr_sat_w(v);
      if ((fin_op.vec && (k != 0)) || ((fin_op.kind == QR_OP_IM) && (k >= 2))) begin
        fin_x[k] = '0;
      end
    end
    // The direction record field of a vectoring, from the stages' direction registers (a
    // rotation's field is not written).
    fin_dir.dir = rd_re;
    if (fin_op.kind == QR_OP_IM) begin
      fin_dir = '0;
      fin_dir[CORDIC_2D_ITER] = fin_op.coarse;
      for (int unsigned n = 0; n < CORDIC_4D_ITER; n++) begin
        if (QR_4D_AS_2D[n] >= 0) begin
          fin_dir[(QR_4D_AS_2D[n]>=0)?QR_4D_AS_2D[n] : 0] = rd_im[n];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid[0] && fin_op.vec && (fin_op.kind == QR_OP_IM)) begin
      coarse_q[fin_op.slot][fin_op.set] <= fin_op.coarse;
    end
  end

  // The result goes straight into the register bank, whose words are the output register.
  assign out_valid_o = c_valid[0];
  assign out_op_o    = fin_op;
  assign out_x_o     = fin_x;
  assign out_dir_o   = fin_dir;

  logic unused_c_valid;
  assign unused_c_valid = ^c_valid[3:1];

endmodule
