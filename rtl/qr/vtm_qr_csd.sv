// vtm_qr_csd: multiplication by a canonical-signed-digit constant, round half up.
// Function: out = (sum over the constant's digits of c_k * (x << (PC - p_k)) + 2^(SHIFT-1))
//   >> SHIFT, exact modulo 2^ACC_W; NSEL constants, chosen per operation by sel_i, all aligned to
//   the common fraction PC (aligning changes no result). Each digit's term is the IN_W-bit word
//   with its sign bit inverted (an unsigned value 2^(IN_W-1) above x, or above ~x for a negative
//   digit) at its shift; the offsets, the round-half-up bit and the +1 of each negative digit
//   form one constant operand, so no term is sign-extended across the accumulator. A carry-save
//   tree reduces the terms and the constant to two vectors (four full-adder levels); their low
//   SHIFT bits are added for the carry out of them only, and the upper parts are added with that
//   carry. LAT = 2: register stage A holds the upper parts and the carry, stage B the result;
//   LAT = 1: the whole sum in one register stage. SHIFT = PC gives the gain compensation (result
//   with the fraction of x), SHIFT = PC + 5 the R normalisation (specification, "Output stage").
// Latency: LAT cycles. Handshakes: none (in_valid_i only enables the registers).
module vtm_qr_csd
  import vtm_qr_pkg::*;
#(
    parameter int unsigned IN_W  = QR_C,
    parameter int unsigned NSEL  = 1,
    parameter vtm_qr_csd_t [NSEL-1:0] CONSTS = QR_CSD_K2,
    parameter int unsigned PC    = 16,
    parameter int unsigned SHIFT = 16,
    parameter int unsigned LAT   = 2,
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

  if ((IN_W + PC > QR_ACC_W) || (LAT < 1) || (LAT > 2)) begin : gen_param_check
    $error("vtm_qr_csd: the accumulator is too narrow for IN_W and PC, or LAT not 1 or 2");
  end

  typedef logic [QR_ACC_W-1:0] acc_t;
  typedef logic [OutW-1:0] hi_t;

  function automatic acc_t csa_sum(input acc_t a, input acc_t b, input acc_t c);
    return a ^ b ^ c;
  endfunction

  function automatic acc_t csa_carry(input acc_t a, input acc_t b, input acc_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  acc_t [Ops-1:0] op;
  acc_t [    5:0] l1;
  acc_t [    3:0] l2;
  acc_t [    2:0] l3;
  acc_t           sum_d;
  acc_t           carry_d;
  logic [SHIFT:0] low_d;

  // Operand of one digit at shift sh: the word with its sign bit inverted (x + 2^(IN_W-1), or
  // ~x + 2^(IN_W-1) for a negative digit), an unsigned value, so the bits above it are zero.
  function automatic acc_t digit_term(input logic signed [IN_W-1:0] x, input logic neg,
                                      input int unsigned sh);
    logic [IN_W-1:0] u;
    u = neg ? unsigned'(~x) : unsigned'(x);
    u[IN_W-1] = ~u[IN_W-1];
    return acc_t'(u) << sh;
  endfunction

  // Constant operand of a constant: the rounding bit 2^(SHIFT-1); per negative digit the +1 of
  // its two's complement negation (~(x << sh) + 1) and the ones ~(x << sh) has below bit sh;
  // minus the offset 2^(IN_W-1+sh) of every digit's unsigned term. Modulo 2^ACC_W.
  function automatic acc_t const_operand(input vtm_qr_csd_t k_csd);
    acc_t cst;
    int unsigned sh;
    cst = acc_t'(1) << (SHIFT - 1);
    for (int unsigned k = 0; k < CSD_DIGITS; k++) begin
      sh = PC - 32'(k_csd[k].pos);
      if (k_csd[k].used && k_csd[k].neg) begin
        cst = cst + acc_t'(1);
        cst = cst + ((acc_t'(1) << sh) - acc_t'(1));
      end
      if (k_csd[k].used) begin
        cst = cst - (acc_t'(1) << (IN_W - 1 + sh));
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
            op[k] = digit_term(in_x_i, CONSTS[a][k].neg, PC - 32'(CONSTS[a][k].pos));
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

  // The low SHIFT bits of the sum only carry into the result.
  assign low_d = {1'b0, sum_d[SHIFT-1:0]} + {1'b0, carry_d[SHIFT-1:0]};

  if (LAT == 2) begin : gen_two
    logic valid_a_q;
    logic valid_b_q;
    hi_t  sum_hi_q;
    hi_t  carry_hi_q;
    logic low_cout_q;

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
        sum_hi_q   <= sum_d[QR_ACC_W-1:SHIFT];
        carry_hi_q <= carry_d[QR_ACC_W-1:SHIFT];
        low_cout_q <= low_d[SHIFT];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_a_q) begin
        out_y_o <= signed'(sum_hi_q + carry_hi_q + hi_t'(low_cout_q));
      end
    end

    assign out_valid_o = valid_b_q;
  end else begin : gen_one
    logic valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= in_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        out_y_o <= signed'(hi_t'(sum_d[QR_ACC_W-1:SHIFT]) + hi_t'(carry_d[QR_ACC_W-1:SHIFT]) +
                           hi_t'(low_d[SHIFT]));
      end
    end

    assign out_valid_o = valid_q;
  end

  logic unused_low;
  assign unused_low = ^low_d[SHIFT-1:0];

endmodule
