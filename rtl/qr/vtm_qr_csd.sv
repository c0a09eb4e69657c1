// vtm_qr_csd: multiplication by a canonical-signed-digit constant, round half up (the QR
//   engine's gain compensation and normalisation, and the rotation replay's compensation).
// Function: out = (sum over the constant's digits of c_k * (x << (PC - p_k)) + 2^(SHIFT-1))
//   >> SHIFT, exact modulo 2^ACC_W (ACC_W = IN_W + PC holds every constant of at most 1);
//   NSEL constants, chosen by sel_i (ignored for one), aligned to the common fraction PC. Each
//   digit's term is the IN_W-bit word with its sign bit inverted (x + 2^(IN_W-1), or ~x for a
//   negative digit) at its shift; the offsets, the round-half-up bit and the +1 of each
//   negative digit form one constant operand, so no term is sign-extended. A carry-save tree
//   reduces them to two vectors; the low SHIFT bits only carry into the upper parts' add. LAT =
//   2: stage A holds the upper parts and the carry, stage B the result; LAT = 1: one register
//   stage, where the unity constant (one digit +0, with SHIFT = PC) is no tree input: the
//   register takes x. ADD_BK: the adds are Brent-Kung networks (vtm_qr_add). SHIFT = PC: gain
//   compensation; SHIFT = PC + 5: R normalisation (specification, "Output stage").
// Latency: LAT cycles. Handshakes: none (in_valid_i only enables the registers).
module vtm_qr_csd
  import vtm_qr_pkg::*;
#(
    parameter  int unsigned            IN_W   = QR_C,
    parameter  int unsigned            NSEL   = 1,
    parameter  vtm_qr_csd_t [NSEL-1:0] CONSTS = QR_CSD_K2,
    parameter  int unsigned            PC     = 16,
    parameter  int unsigned            SHIFT  = 16,
    parameter  int unsigned            LAT    = 2,
    parameter  int unsigned            ACC_W  = QR_ACC_W,
    parameter  bit                     ADD_BK = 1'b0,
    localparam int unsigned            SelW   = (NSEL > 1) ? $clog2(NSEL) : 1,
    localparam int unsigned            OutW   = ACC_W - SHIFT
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

  if ((IN_W + PC > ACC_W) || (LAT < 1) || (LAT > 2) || (SHIFT < 1) || (SHIFT >= ACC_W) ||
      (SHIFT < PC)) begin : gen_param_check
    $error("vtm_qr_csd: ACC_W below IN_W + PC, LAT not 1 or 2, or SHIFT out of PC .. ACC_W-1");
  end
  for (genvar a = 0; a < NSEL; a++) begin : gen_const_check
    for (genvar k = 0; k < CSD_DIGITS; k++) begin : gen_digit
      if (CONSTS[a][k].used && (int'(CONSTS[a][k].pos) > int'(PC))) begin : gen_pos
        $error("vtm_qr_csd: a digit below the common fraction PC");
      end
    end
  end

  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [OutW-1:0] hi_t;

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

  // The one-stage form on an accumulator of IN_W + PC bits passes x for the unity constant
  // instead of summing it (the result is then x itself).
  localparam bit Bypass = (LAT == 1) && (SHIFT == PC) && (ACC_W == IN_W + PC);

  function automatic bit has_one();
    bit h;
    h = 1'b0;
    for (int unsigned a = 0; a < NSEL; a++) begin
      h = h | is_one(CONSTS[a]);
    end
    return h;
  endfunction
  localparam bit HasOne = Bypass && has_one();

  // Constant a of the selection is the selected one (sel_i is ignored with one constant).
  function automatic bit selected(input logic [SelW-1:0] sel, input logic [SelW-1:0] a);
    return (NSEL == 1) || (sel == a);
  endfunction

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
      if (selected(sel_i, SelW'(a)) && !(HasOne && is_one(CONSTS[a]))) begin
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

  // The low SHIFT bits of the sum only carry into the result: their carry out (low_co) and
  // the upper parts' sum with it (hi_sum, from the registered parts in the two-stage form).
  logic low_co;
  hi_t  hi_a;
  hi_t  hi_b;
  logic hi_cin;
  hi_t  hi_sum;

  if (ADD_BK && (LAT == 1)) begin : gen_add_bk1
    // One stage: one network over the whole accumulator, its low SHIFT bits dropped.
    acc_t total;
    logic unused_co;
    vtm_qr_add #(
        .W(ACC_W)
    ) u_add (
        .a_i  (sum_d),
        .b_i  (carry_d),
        .cin_i(1'b0),
        .s_o  (total),
        .co_o (unused_co)
    );
    assign low_co = 1'b0;
    assign hi_sum = total[ACC_W-1:SHIFT];
    logic unused_low;
    assign unused_low = ^{total[SHIFT-1:0], unused_co, hi_a, hi_b, hi_cin, low_co};
  end else if (ADD_BK) begin : gen_add_bk2
    logic [SHIFT-1:0] low_s;
    logic             unused_hi_co;
    vtm_qr_add #(
        .W(SHIFT)
    ) u_low (
        .a_i  (sum_d[SHIFT-1:0]),
        .b_i  (carry_d[SHIFT-1:0]),
        .cin_i(1'b0),
        .s_o  (low_s),
        .co_o (low_co)
    );
    vtm_qr_add #(
        .W(OutW)
    ) u_hi (
        .a_i  (hi_a),
        .b_i  (hi_b),
        .cin_i(hi_cin),
        .s_o  (hi_sum),
        .co_o (unused_hi_co)
    );
    logic unused_low;
    assign unused_low = ^{low_s, unused_hi_co};
  end else begin : gen_add_inf
    logic [SHIFT:0] low_d;
    assign low_d  = {1'b0, sum_d[SHIFT-1:0]} + {1'b0, carry_d[SHIFT-1:0]};
    assign low_co = low_d[SHIFT];
    assign hi_sum = hi_a + hi_b + hi_t'(hi_cin);
    logic unused_low;
    assign unused_low = ^low_d[SHIFT-1:0];
  end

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
        sum_hi_q   <= sum_d[ACC_W-1:SHIFT];
        carry_hi_q <= carry_d[ACC_W-1:SHIFT];
        low_cout_q <= low_co;
      end
    end

    assign hi_a   = sum_hi_q;
    assign hi_b   = carry_hi_q;
    assign hi_cin = low_cout_q;

    always_ff @(posedge clk_i) begin
      if (valid_a_q) begin
        out_y_o <= signed'(hi_sum);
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

    assign hi_a   = sum_d[ACC_W-1:SHIFT];
    assign hi_b   = carry_d[ACC_W-1:SHIFT];
    assign hi_cin = low_co;

    if (HasOne) begin : gen_bypass
      logic one;

      // The selected constant is the unity constant.
      always_comb begin
        one = 1'b0;
        for (int unsigned a = 0; a < NSEL; a++) begin
          if (is_one(CONSTS[a]) && selected(sel_i, SelW'(a))) begin
            one = 1'b1;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (in_valid_i) begin
          out_y_o <= one ? in_x_i : signed'(hi_sum);
        end
      end
    end else begin : gen_sum
      always_ff @(posedge clk_i) begin
        if (in_valid_i) begin
          out_y_o <= signed'(hi_sum);
        end
      end
    end

    assign out_valid_o = valid_q;
  end

  // sel_i is unused with one constant.
  logic unused_sel;
  assign unused_sel = ^sel_i;

endmodule
