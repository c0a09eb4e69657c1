// vtm_rep_csd: gain compensation of the rotation replay: multiplication by a canonical-signed-
//   digit constant, round half up (the arithmetic of vtm_qr_csd, rtl/qr, on an accumulator of
//   IN_W + PC bits).
// Function: out = (sum over the constant's digits of c_k * (x << (PC - p_k)) + 2^(PC-1)) >> PC,
//   exact: with every constant at most 1 (2^PC over 2^PC), abs(acc) < 2^(IN_W - 1 + PC), so
//   IN_W + PC bits hold it and the two's-complement sums below wrap nowhere in the result.
//   NSEL constants, chosen per operation by sel_i, aligned to the common fraction PC (aligning
//   changes no result). A negative digit enters as the inverted term; its +1 joins the rounding
//   constant. The unity constant (one digit +0: csd(x, 1) = x exactly) is no tree input: the
//   result register takes x itself for it. One register stage: the carry-save tree, one add
//   (vtm_rep_add) and the shift, registered.
// Latency: 1 cycle. Handshakes: none (in_valid_i only enables the register).
module vtm_rep_csd
  import vtm_qr_pkg::*;
#(
    parameter  int unsigned            IN_W   = QR_C,
    parameter  int unsigned            NSEL   = 1,
    parameter  vtm_qr_csd_t [NSEL-1:0] CONSTS = QR_CSD_K2,
    parameter  int unsigned            PC     = 16,
    localparam int unsigned            SelW   = (NSEL > 1) ? $clog2(NSEL) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    input  logic signed [IN_W-1:0] in_x_i,
    input  logic        [SelW-1:0] sel_i,
    output logic                   out_valid_o,
    output logic signed [IN_W-1:0] out_y_o
);

  localparam int unsigned AccW = IN_W + PC;
  localparam int unsigned Ops = CSD_DIGITS + 1;

  if ((PC < 1) || (PC > 31)) begin : gen_pc_check
    $error("vtm_rep_csd: PC must be 1 .. 31");
  end
  for (genvar a = 0; a < NSEL; a++) begin : gen_const_check
    for (genvar k = 0; k < CSD_DIGITS; k++) begin : gen_digit
      if (CONSTS[a][k].used && (int'(CONSTS[a][k].pos) > int'(PC))) begin : gen_pos
        $error("vtm_rep_csd: a digit below the common fraction PC");
      end
    end
  end

  typedef logic [AccW-1:0] acc_t;

  // Constant a is the unity constant: a single used digit, positive, at position 0.
  function automatic bit is_one(input vtm_qr_csd_t k_csd);
    int unsigned n;
    bit          ok;
    n  = 0;
    ok = 1'b1;
    for (int unsigned k = 0; k < CSD_DIGITS; k++) begin
      if (k_csd[k].used) begin
        n++;
        if (k_csd[k].neg || (k_csd[k].pos != '0)) begin
          ok = 1'b0;
        end
      end
    end
    return ok && (n == 1);
  endfunction

  function automatic acc_t csa_sum(input acc_t a, input acc_t b, input acc_t c);
    return a ^ b ^ c;
  endfunction

  function automatic acc_t csa_carry(input acc_t a, input acc_t b, input acc_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // Rounding plus one per negative digit of a constant.
  function automatic acc_t const_operand(input vtm_qr_csd_t k_csd);
    acc_t cst;
    cst = acc_t'(1) << (PC - 1);
    for (int unsigned k = 0; k < CSD_DIGITS; k++) begin
      if (k_csd[k].used && k_csd[k].neg) begin
        cst = cst + acc_t'(1);
      end
    end
    return cst;
  endfunction

  acc_t [Ops-1:0] op;
  acc_t           xa;
  acc_t [    5:0] l1;
  acc_t [    3:0] l2;
  acc_t [    2:0] l3;
  acc_t           sum_d;
  acc_t           carry_d;
  logic           valid_q;
  logic           one;
  acc_t           total;

  assign xa = acc_t'(in_x_i);

  always_comb begin
    op = '0;
    for (int unsigned a = 0; a < NSEL; a++) begin
      if (!is_one(CONSTS[a]) && ((NSEL == 1) || (sel_i == SelW'(a)))) begin
        for (int unsigned k = 0; k < CSD_DIGITS; k++) begin
          if (CONSTS[a][k].used) begin
            op[k] = xa << (PC - 32'(CONSTS[a][k].pos));
            if (CONSTS[a][k].neg) begin
              op[k] = ~op[k];
            end
          end
        end
        op[CSD_DIGITS] = const_operand(CONSTS[a]);
      end
    end
  end

  // Carry-save tree: 9 -> 6 -> 4 -> 3 -> 2.
  always_comb begin
    l1[0]   = csa_sum(op[0], op[1], op[2]);
    l1[1]   = csa_carry(op[0], op[1], op[2]);
    l1[2]   = csa_sum(op[3], op[4], op[5]);
    l1[3]   = csa_carry(op[3], op[4], op[5]);
    l1[4]   = csa_sum(op[6], op[7], op[8]);
    l1[5]   = csa_carry(op[6], op[7], op[8]);
    l2[0]   = csa_sum(l1[0], l1[1], l1[2]);
    l2[1]   = csa_carry(l1[0], l1[1], l1[2]);
    l2[2]   = csa_sum(l1[3], l1[4], l1[5]);
    l2[3]   = csa_carry(l1[3], l1[4], l1[5]);
    l3[0]   = csa_sum(l2[0], l2[1], l2[2]);
    l3[1]   = csa_carry(l2[0], l2[1], l2[2]);
    l3[2]   = l2[3];
    sum_d   = csa_sum(l3[0], l3[1], l3[2]);
    carry_d = csa_carry(l3[0], l3[1], l3[2]);
  end

  // The selected constant is the unity constant.
  always_comb begin
    one = 1'b0;
    for (int unsigned a = 0; a < NSEL; a++) begin
      if (is_one(CONSTS[a]) && ((NSEL == 1) || (sel_i == SelW'(a)))) begin
        one = 1'b1;
      end
    end
  end

  logic unused_co;

  vtm_rep_add #(
      .W(AccW)
  ) u_add (
      .a_i  (sum_d),
      .b_i  (carry_d),
      .cin_i(1'b0),
      .s_o  (total),
      .co_o (unused_co)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      out_y_o <= one ? in_x_i : signed'(total[AccW-1:PC]);
    end
  end

  assign out_valid_o = valid_q;

  // The low PC bits of the sum only carry the rounding into the result; sel_i is unused with
  // one constant.
  logic unused_csd;
  assign unused_csd = ^{total[PC-1:0], sel_i, unused_co};

endmodule
