// vtm_qr_proc3d: pipelined, folded Householder 3D CORDIC processor (stage S3).
// Function: RE operations on the real vector (x1, x2, x3) of one column part: the 17
//   micro-rotations in two passes through the same 9 register stages of one (vtm_qr_ms3d:
//   micro-rotations 0 .. 8 in the first pass, 9 .. 16 in the second, the last stage passing
//   through in it), gain compensation by the K3 canonical-signed-digit constant, saturation to
//   W. An operation leaving the last stage in its first pass re-enters the first stage in place
//   of a new one, so an operation issued in cycle t blocks the issue in cycle t + 9
//   (in_ready_o low): at most nine operations in any eighteen cycles, every one with the same
//   latency, in order. No coarse rotation (the operands of a Re pass are non-negative after
//   their Im pass). Vectorings keep only x1.
// Latency: 20 register stages (1 input, 2 x 9 micro-rotation, 1 compensation); the saturation
//   feeds the register bank, written at the end of the 20th cycle after issue.
// Handshakes: in_valid_i qualifies the operation; it must be low while in_ready_o is low.
module vtm_qr_proc3d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 2
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Operation and operands
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  vtm_qr_op_t           in_op_i,
    input  vtm_qr_w_t      [2:0] in_x_i,
    // Result
    output logic                 out_valid_o,
    output vtm_qr_op_t           out_op_o,
    output vtm_qr_w_t      [2:0] out_x_o,
    output vtm_qr_re_dir_t       out_dir_o
);

  // Micro-rotations per register stage (two chained four-operand sums miss the 2 ns clock),
  // the register stages, and the micro-rotations of the first pass (the rest run in the
  // second).
  localparam int unsigned PerStage = 1;
  localparam int unsigned Stages = 9;
  localparam int unsigned FirstA = 9;
  localparam int unsigned Pc = QR_CSD_K3_P;
  localparam int unsigned CsdOutW = QR_ACC_W - Pc;

  if ((PerStage * Stages < FirstA) || (PerStage * Stages < CORDIC_H3_ITER - FirstA))
  begin : gen_fold_check
    $error("vtm_qr_proc3d: the stages must hold each pass's micro-rotations");
  end

  typedef logic signed [CsdOutW-1:0] csd_out_t;

  // Issue history: an operation issued Stages cycles ago returns to the first stage when a new
  // one would reach it.
  logic [Stages-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[Stages-2:0], in_valid_i};
    end
  end

  assign in_ready_o = !issued_q[Stages-1];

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

  logic       [  Stages:0]                    ms_valid;
  vtm_qr_op_t [  Stages:0]                    ms_op;
  logic       [  Stages:0]                    ms_pass_b;
  vtm_qr_c_t  [  Stages:0][         2:0]      ms_x;
  logic                                       recirc;
  logic                                       leave;
  // Stored directions of the leaving operation's slot: first and second pass, per stage.
  logic       [Stages-1:0][PerStage-1:0][1:0] rd_dir_a;
  logic       [Stages-1:0][PerStage-1:0][1:0] rd_dir_b;
  vtm_qr_op_t                                 cd_op_q;

  // The first stage takes an operation back from the last one after its first pass, else the
  // input stage's (never both: in_ready_o).
  assign recirc       = ms_valid[Stages] && !ms_pass_b[Stages];
  assign leave        = ms_valid[Stages] && ms_pass_b[Stages];
  assign ms_valid[0]  = recirc || p0_valid_q;
  assign ms_op[0]     = recirc ? ms_op[Stages] : p0_op_q;
  assign ms_pass_b[0] = recirc;
  assign ms_x[0]      = recirc ? ms_x[Stages] : p0_x_q;

  for (genvar k = 0; k < Stages; k++) begin : gen_ms
    localparam int unsigned NA = PerStage * k;
    localparam int unsigned NB = FirstA + PerStage * k;
    localparam int unsigned Count = (FirstA - NA < PerStage) ? FirstA - NA : PerStage;
    localparam int unsigned CountB = (NB >= CORDIC_H3_ITER) ? 0 :
        ((CORDIC_H3_ITER - NB < Count) ? CORDIC_H3_ITER - NB : Count);
    logic [Count-1:0][1:0] rda;
    logic [Count-1:0][1:0] rdb;
    vtm_qr_ms3d #(
        .SLOTS  (SLOTS),
        .N_A    (NA),
        .N_B    ((CountB > 0) ? NB : 0),
        .COUNT  (Count),
        .COUNT_B(CountB)
    ) u_ms (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .in_valid_i  (ms_valid[k]),
        .in_op_i     (ms_op[k]),
        .in_pass_b_i (ms_pass_b[k]),
        .in_x_i      (ms_x[k]),
        .out_valid_o (ms_valid[k+1]),
        .out_op_o    (ms_op[k+1]),
        .out_pass_b_o(ms_pass_b[k+1]),
        .out_x_o     (ms_x[k+1]),
        .rd_slot_i   (cd_op_q.slot),
        .rd_dir_a_o  (rda),
        .rd_dir_b_o  (rdb)
    );
    always_comb begin
      rd_dir_a[k] = '0;
      rd_dir_b[k] = '0;
      rd_dir_a[k][Count-1:0] = rda;
      rd_dir_b[k][Count-1:0] = rdb;
    end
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
        .in_valid_i (leave && ((k == 0) || !ms_op[Stages].vec)),
        .in_x_i     (ms_x[Stages][k]),
        .sel_i      (1'b0),
        .out_valid_o(c_valid[k]),
        .out_y_o    (c_y[k])
    );
  end

  always_ff @(posedge clk_i) begin
    if (leave) begin
      cd_op_q <= ms_op[Stages];
    end
  end

  // The result goes straight into the register bank, whose words are the output register.
  assign out_valid_o = c_valid[0];
  assign out_op_o    = cd_op_q;
  // The direction record field of a vectoring, from the stages' direction registers (a
  // rotation's field is not written): micro-rotation n < FirstA is stage n / 2 of the first
  // pass, the others stage (n - FirstA) / 2 of the second.
  always_comb begin
    out_dir_o = '0;
    for (int unsigned n = 0; n < CORDIC_H3_ITER; n++) begin
      if (n < FirstA) begin
        out_dir_o.dir[n][1:0] = rd_dir_a[n/PerStage][n%PerStage];
      end else begin
        out_dir_o.dir[n][1:0] = rd_dir_b[(n-FirstA)/PerStage][(n-FirstA)%PerStage];
      end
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
