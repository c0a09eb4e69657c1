// vtm_qr_proc2d: pipelined 2D CORDIC processor (stages S1 and S4).
// Function: one 2D operation per cycle on (x, y) W words: operand register (OPERAND_REG), input
//   stage (W to C, and for an IM vectoring the input coarse rotation: negate when x < 0), 16
//   micro-rotations in 8 register stages of two (vtm_qr_ms2d), gain compensation by the K2
//   canonical-signed-digit constant (vtm_qr_csd, 1 stage), output stage (for an Im pass
//   rotation the output inverse coarse rotation: negate when its vectoring's coarse flag is set;
//   saturation to W). Vectorings keep only x (the pivot). Direction bits and coarse flags are
//   held per (slot, set) in the stages that use them; a vectoring carries its bits to the output
//   as its direction record field (IM: {coarse, dir}; RE: dir[n][0]).
// Latency: 10 register stages, 11 with OPERAND_REG; the result (combinational from the last one)
//   is written into a register bank at the end of that cycle after issue. One operation per
//   cycle, no stall.
// Handshakes: none; in_valid_i qualifies the operation.
module vtm_qr_proc2d
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS       = 2,
    parameter int unsigned SETS        = QR_SETS,
    // Operand register in front of the input stage: S4's operands come from the bank's read
    // port and the stage's operand multiplexers in the issue cycle; S1's from its input register.
    parameter bit          OPERAND_REG = 1'b1,
    // Direction record bits of a vectoring: read from the stages' direction registers when it
    // leaves (DIR_READ), which needs each (slot, set) register written once per tile (S4: one
    // RE vectoring, one IM vectoring per row per tile), or carried down the pipeline (S1, whose
    // one register per stage each row's vectoring overwrites).
    parameter bit          DIR_READ    = 1'b1
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // Operation and operands
    input  logic           in_valid_i,
    input  vtm_qr_op_t     in_op_i,
    input  vtm_qr_w_t      in_x_i,
    input  vtm_qr_w_t      in_y_i,
    // Result
    output logic           out_valid_o,
    output vtm_qr_op_t     out_op_o,
    output vtm_qr_w_t      out_x_o,
    output vtm_qr_w_t      out_y_o,
    output vtm_qr_re_dir_t out_dir_o
);

  // Micro-rotations per register stage, and the register stages they take.
  localparam int unsigned PerStage = 2;
  localparam int unsigned Stages = (CORDIC_2D_ITER + PerStage - 1) / PerStage;
  localparam int unsigned DirSlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned DirSetW = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned CsdOutW = QR_ACC_W - QR_CSD_K2_P;

  // Operand register: with OPERAND_REG the operands, which arrive from the register bank's read
  // port and the stage's operand multiplexers in the issue cycle, are registered, so that the
  // coarse rotation (a negation, a carry chain across the word) starts from a register.
  logic       opnd_valid;
  vtm_qr_op_t opnd_op;
  vtm_qr_w_t  opnd_x;
  vtm_qr_w_t  opnd_y;

  if (OPERAND_REG) begin : gen_operand_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opnd_valid <= 1'b0;
      end else begin
        opnd_valid <= in_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        opnd_op <= in_op_i;
        opnd_x  <= in_x_i;
        opnd_y  <= in_y_i;
      end
    end
  end else begin : gen_no_operand_reg
    assign opnd_valid = in_valid_i;
    assign opnd_op    = in_op_i;
    assign opnd_x     = in_x_i;
    assign opnd_y     = in_y_i;
  end

  // Input stage: W to C and the coarse rotation.
  logic       p0_valid_q;
  vtm_qr_op_t p0_op_q;
  vtm_qr_c_t  p0_x_q;
  vtm_qr_c_t  p0_y_q;
  vtm_qr_op_t p0_op_d;
  vtm_qr_c_t  p0_x_d;
  vtm_qr_c_t  p0_y_d;

  always_comb begin
    p0_op_d        = opnd_op;
    p0_x_d         = vtm_qr_c_t'(opnd_x);
    p0_y_d         = vtm_qr_c_t'(opnd_y);
    p0_op_d.coarse = 1'b0;
    if ((opnd_op.kind == QR_OP_IM) && opnd_op.vec && opnd_x[QR_W-1]) begin
      p0_op_d.coarse = 1'b1;
      p0_x_d         = -p0_x_d;
      p0_y_d         = -p0_y_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p0_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= opnd_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opnd_valid) begin
      p0_op_q <= p0_op_d;
      p0_x_q  <= p0_x_d;
      p0_y_q  <= p0_y_d;
    end
  end

  // Micro-rotation stages.
  vtm_qr_op_t                                          fin_op;
  logic       [CORDIC_2D_ITER-1:0]                     rd_dir;
  logic       [          Stages:0]                     ms_valid;
  vtm_qr_op_t [          Stages:0]                     ms_op;
  vtm_qr_c_t  [          Stages:0]                     ms_x;
  vtm_qr_c_t  [          Stages:0]                     ms_y;
  logic       [          Stages:0][CORDIC_2D_ITER-1:0] ms_dir;

  assign ms_valid[0] = p0_valid_q;
  assign ms_op[0]    = p0_op_q;
  assign ms_x[0]     = p0_x_q;
  assign ms_y[0]     = p0_y_q;
  assign ms_dir[0]   = '0;

  for (genvar k = 0; k < Stages; k++) begin : gen_ms
    localparam int unsigned First = PerStage * k;
    localparam int unsigned Count = (CORDIC_2D_ITER - First < PerStage) ? CORDIC_2D_ITER - First
                                                                       : PerStage;
    vtm_qr_ms2d #(
        .SLOTS(SLOTS),
        .SETS(SETS),
        .SHIFT(First),
        .COUNT(Count),
        .DIR_CARRY(!DIR_READ)
    ) u_ms (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ms_valid[k]),
        .in_op_i    (ms_op[k]),
        .in_x_i     (ms_x[k]),
        .in_y_i     (ms_y[k]),
        .in_dir_i   (ms_dir[k]),
        .out_valid_o(ms_valid[k+1]),
        .out_op_o   (ms_op[k+1]),
        .out_x_o    (ms_x[k+1]),
        .out_y_o    (ms_y[k+1]),
        .out_dir_o  (ms_dir[k+1]),
        .rd_slot_i  (fin_op.slot),
        .rd_set_i   (fin_op.set),
        .rd_dir_o   (rd_dir[First+:Count])
    );
  end

  // Gain compensation of both outputs; the operation waits beside it.
  logic                             cx_valid;
  logic                             cy_valid;
  logic signed [       CsdOutW-1:0] cx;
  logic signed [       CsdOutW-1:0] cy;
  vtm_qr_op_t                       cd_op_q;
  logic        [CORDIC_2D_ITER-1:0] cd_dir_q;

  vtm_qr_csd #(
      .IN_W  (QR_C),
      .NSEL  (1),
      .CONSTS(QR_CSD_K2),
      .PC    (QR_CSD_K2_P),
      .SHIFT (QR_CSD_K2_P),
      .LAT   (1)
  ) u_csd_x (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ms_valid[Stages]),
      .in_x_i     (ms_x[Stages]),
      .sel_i      (1'b0),
      .out_valid_o(cx_valid),
      .out_y_o    (cx)
  );

  vtm_qr_csd #(
      .IN_W  (QR_C),
      .NSEL  (1),
      .CONSTS(QR_CSD_K2),
      .PC    (QR_CSD_K2_P),
      .SHIFT (QR_CSD_K2_P),
      .LAT   (1)
  ) u_csd_y (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ms_valid[Stages] & ~ms_op[Stages].vec),
      .in_x_i     (ms_y[Stages]),
      .sel_i      (1'b0),
      .out_valid_o(cy_valid),
      .out_y_o    (cy)
  );

  always_ff @(posedge clk_i) begin
    if (ms_valid[Stages]) begin
      cd_op_q <= ms_op[Stages];
    end
  end

  if (DIR_READ) begin : gen_dir_read
    // The stages carry no direction bits (ms_dir is zero); the record reads rd_dir.
    assign cd_dir_q = '0;
    logic unused_ms_dir;
    assign unused_ms_dir = ^ms_dir;
  end else begin : gen_dir_carry
    always_ff @(posedge clk_i) begin
      if (ms_valid[Stages]) begin
        cd_dir_q <= ms_dir[Stages];
      end
    end
    logic unused_rd_dir;
    assign unused_rd_dir = ^rd_dir;
  end

  // Output stage: inverse coarse rotation of Im pass rotations, saturation to W.
  logic           [         SLOTS-1:0][SETS-1:0] coarse_q;
  logic           [      DirSlotW-1:0]           fin_slot;
  logic           [       DirSetW-1:0]           fin_set;
  logic           [CORDIC_2D_ITER-1:0]           fin_bits;
  logic                                          fin_neg;
  vtm_qr_c_t                                     fin_x;
  vtm_qr_c_t                                     fin_y;
  vtm_qr_re_dir_t                                fin_dir;

  assign fin_op   = cd_op_q;
  assign fin_slot = (SLOTS > 1) ? fin_op.slot[DirSlotW-1:0] : '0;
  assign fin_set  = (SETS > 1) ? fin_op.set[DirSetW-1:0] : '0;

  always_comb begin
    fin_neg = (fin_op.kind == QR_OP_IM) && !fin_op.vec && coarse_q[fin_slot][fin_set];
    fin_x   = vtm_qr_c_t'(cx);
    fin_y   = vtm_qr_c_t'(cy);
    if (fin_neg) begin
      fin_x = -fin_x;
      fin_y = -fin_y;
    end
    fin_bits = DIR_READ ? rd_dir : cd_dir_q;
    fin_dir  = '0;
    if (fin_op.kind == QR_OP_IM) begin
      fin_dir[CORDIC_2D_ITER:0] = {fin_op.coarse, fin_bits};
    end else begin
      for (int unsigned n = 0; n < CORDIC_2D_ITER; n++) begin
        fin_dir.dir[n][0] = fin_bits[n];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cx_valid && fin_op.vec && (fin_op.kind == QR_OP_IM)) begin
      coarse_q[fin_slot][fin_set] <= fin_op.coarse;
    end
  end

  // The result goes straight into the register bank, whose words are the output register.
  assign out_valid_o = cx_valid;
  assign out_op_o    = fin_op;
  assign out_x_o     = qr_sat_w(fin_x);
  assign out_y_o     = fin_op.vec ? vtm_qr_w_t'(0) : qr_sat_w(fin_y);
  assign out_dir_o   = fin_dir;

  // cy_valid equals cx_valid for rotations; vectorings leave y uncompensated.
  // The compensated words fit C; the wider bits of the csd result are its sign extension.
  logic unused_cy_valid;
  assign unused_cy_valid = ^{cy_valid, cx[CsdOutW-1:QR_C], cy[CsdOutW-1:QR_C]};

endmodule
