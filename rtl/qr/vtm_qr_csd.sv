// vtm_qr_csd: multiplication by a canonical-signed-digit constant, round half up.
// Function: out = (sum over the constant's digits of c_k * (x << (PC - p_k)) + 2^(SHIFT-1))
//   >> SHIFT, exact in ACC_W bits; NSEL constants, chosen per operation by sel_i, all aligned to
//   the common fraction PC (aligning changes no result). A negative digit enters as the inverted
//   term; its +1 joins the rounding constant. Register stage A reduces the up to CSD_DIGITS terms
//   and the constant to two carry-save vectors (four full-adder levels); stage B adds them and
//   shifts. SHIFT = PC gives the gain compensation (result with the fraction of x), SHIFT = PC + 5
//   the R normalisation (specification, "Output stage").
// Latency: 2 cycles. Handshakes: none (in_valid_i only enables the registers).
module vtm_qr_csd
  import vtm_qr_pkg::*;
#(
    parameter int unsigned IN_W  = QR_C,
    parameter int unsigned NSEL  = 1,
    parameter vtm_qr_csd_t [NSEL-1:0] CONSTS = QR_CSD_K2,
    parameter int unsigned PC    = 16,
    parameter int unsigned SHIFT = 16,
    localparam int unsigned SelW = (NSEL > 1) ? $clog2(NSEL) : 1,
    localparam int unsigned OutW = QR_ACC_W - SHIFT
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    input  logic signed [IN_W-1:0] in_x_i,
    input  logic        [SelW-1:0] sel_i,
    output logic                   out_valid_o,
    output logic signed [OutW-1:0] out_y_o
);

  localparam int unsigned Ops = CSD_DIGITS + 1;

  if (IN_W + PC > QR_ACC_W) begin : gen_width_check
    $error("vtm_qr_csd: the accumulator is too narrow for IN_W and PC");
  end

  typedef logic [QR_ACC_W-1:0] acc_t;

  function automatic acc_t csa_sum(input acc_t a, input acc_t b, input acc_t c);
    return a ^ b ^ c;
  endfunction

  function automatic acc_t csa_carry(input acc_t a, input acc_t b, input acc_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  acc_t [Ops-1:0] op;
  acc_t           xa;
  acc_t [    5:0] l1;
  acc_t [    3:0] l2;
  acc_t [    2:0] l3;
  acc_t           sum_d;
  acc_t           carry_d;
  acc_t           sum_q;
  acc_t           carry_q;
  logic           valid_a_q;
  logic           valid_b_q;
  acc_t           total;

  assign xa = acc_t'(signed'(in_x_i));

  // Terms of the selected constant, and the constant operand: rounding plus one per negative
  // digit.
  function automatic acc_t const_operand(input vtm_qr_csd_t k_csd);
    acc_t cst;
    cst = acc_t'(1) << (SHIFT - 1);
    for (int unsigned k = 0; k < CSD_DIGITS; k++) begin
      if (k_csd[k].used && k_csd[k].neg) begin
        cst = cst + acc_t'(1);
      end
    end
    return cst;
  endfunction

  always_comb begin
    op = '0;
    for (int unsigned a = 0; a < NSEL; a++) begin
      if (sel_i == SelW'(a)) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
      valid_b_q <= 1'b0;
    end else begin
      valid_a_q <= in_valid_i;
      valid_b_q <= valid_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      sum_q   <= sum_d;
      carry_q <= carry_d;
    end
  end

  assign total = sum_q + carry_q;

  always_ff @(posedge clk_i) begin
    if (valid_a_q) begin
      out_y_o <= signed'(total[QR_ACC_W-1:SHIFT]);
    end
  end

  assign out_valid_o = valid_b_q;

  // The low SHIFT bits of the sum only carry the rounding into the result.
  logic unused_total_low;
  assign unused_total_low = ^total[SHIFT-1:0];

endmodule
