// vtm_qr_proc3d: pipelined Householder 3D CORDIC processor (stage S3).
// Function: one RE operation per cycle on the real vector (x1, x2, x3) of one column part:
//   17 micro-rotations, two per register stage (vtm_qr_ms3d), gain compensation by the K3
//   canonical-signed-digit constant, saturation to W. No coarse rotation (the operands of a Re
//   pass are non-negative after their Im pass). Vectorings keep only x1.
// Latency: 11 register stages (1 input, 9 micro-rotation, 1 compensation); the saturation
//   feeds the register bank, written at the end of the 11th cycle after issue. No stall.
// Handshakes: none; in_valid_i qualifies the operation.
module vtm_qr_proc3d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 2
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Operation and operands
    input  logic                 in_valid_i,
    input  vtm_qr_op_t           in_op_i,
    input  vtm_qr_w_t      [2:0] in_x_i,
    // Result
    output logic                 out_valid_o,
    output vtm_qr_op_t           out_op_o,
    output vtm_qr_w_t      [2:0] out_x_o,
    output vtm_qr_re_dir_t       out_dir_o
);

  // Micro-rotations per register stage, and the register stages they take.
  localparam int unsigned PerStage = 2;
  localparam int unsigned Stages = (CORDIC_H3_ITER + PerStage - 1) / PerStage;
  localparam int unsigned Pc = QR_CSD_K3_P;
  localparam int unsigned CsdOutW = QR_ACC_W - Pc;

  typedef logic signed [CsdOutW-1:0] csd_out_t;

  logic             p0_valid_q;
  vtm_qr_op_t       p0_op_q;
  vtm_qr_c_t  [2:0] p0_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      p0_op_q <= in_op_i;
      for (int unsigned k = 0; k < 3; k++) begin
        p0_x_q[k] <= vtm_qr_c_t'(in_x_i[k]);
      end
    end
  end

  logic       [          Stages:0]      ms_valid;
  vtm_qr_op_t [          Stages:0]      ms_op;
  vtm_qr_c_t  [          Stages:0][2:0] ms_x;
  // Stored directions of the leaving operation's slot, per micro-rotation.
  logic       [CORDIC_H3_ITER-1:0][1:0] rd_dir;
  vtm_qr_op_t                           cd_op_q;

  assign ms_valid[0] = p0_valid_q;
  assign ms_op[0]    = p0_op_q;
  assign ms_x[0]     = p0_x_q;

  for (genvar k = 0; k < Stages; k++) begin : gen_ms
    localparam int unsigned First = PerStage * k;
    localparam int unsigned Count = (CORDIC_H3_ITER - First < PerStage) ? CORDIC_H3_ITER - First
                                                                       : PerStage;
    vtm_qr_ms3d #(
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
        .rd_slot_i  (cd_op_q.slot),
        .rd_dir_o   (rd_dir[First+:Count])
    );
  end

  logic     [2:0] c_valid;
  csd_out_t [2:0] c_y;

  for (genvar k = 0; k < 3; k++) begin : gen_csd
    vtm_qr_csd #(
        .IN_W  (QR_C),
        .NSEL  (1),
        .CONSTS(QR_CSD_K3),
        .PC    (Pc),
        .SHIFT (Pc),
        .LAT   (1)
    ) u_csd (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ms_valid[Stages] && ((k == 0) || !ms_op[Stages].vec)),
        .in_x_i     (ms_x[Stages][k]),
        .sel_i      (1'b0),
        .out_valid_o(c_valid[k]),
        .out_y_o    (c_y[k])
    );
  end

  always_ff @(posedge clk_i) begin
    if (ms_valid[Stages]) begin
      cd_op_q <= ms_op[Stages];
    end
  end

  // The result goes straight into the register bank, whose words are the output register.
  assign out_valid_o = c_valid[0];
  assign out_op_o    = cd_op_q;
  // The direction record field of a vectoring, from the stages' direction registers (a
  // rotation's field is not written).
  always_comb begin
    out_dir_o = '0;
    for (int unsigned n = 0; n < CORDIC_H3_ITER; n++) begin
      out_dir_o.dir[n][1:0] = rd_dir[n];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      out_x_o[k] = (cd_op_q.vec && (k != 0)) ? vtm_qr_w_t'(0) : qr_sat_w(vtm_qr_c_t'(c_y[k]));
    end
  end

  logic unused_c_valid;
  assign unused_c_valid = ^c_valid[2:1];

endmodule
