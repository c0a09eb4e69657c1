// tb_qr_csd_one: exhaustive check of one vtm_qr_csd configuration.
// Function: drives every input code (and every constant select below NSEL) once, one per cycle
//   from cnt_i, and compares each result LAT cycles later with the specification's csd
//   formula, computed here in 64-bit integer arithmetic: (sum over the digits of
//   c_k * (x << (PC - p_k)) + 2^(SHIFT-1)) >> SHIFT, taken to the module's output width.
//   Counts mismatches in err_o and the compared results in cmp_o.
// Latency: LAT cycles from a code to its comparison. Handshakes: none.
module tb_qr_csd_one
  import vtm_qr_pkg::*;
#(
    parameter int unsigned IN_W = 24,
    parameter int unsigned NSEL = 1,
    parameter vtm_qr_csd_t [NSEL-1:0] CONSTS = QR_CSD_K2,
    parameter int unsigned PC = 16,
    parameter int unsigned SHIFT = 16,
    parameter int unsigned LAT = 2,
    parameter int unsigned ACC_W = QR_ACC_W,
    parameter bit ADD_BK = 1'b0,
    localparam int unsigned SelW = (NSEL > 1) ? $clog2(NSEL) : 1,
    localparam int unsigned OutW = ACC_W - SHIFT
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Code to convert: input word in the low IN_W bits, constant select above it
    input  logic   [IN_W+SelW-1:0] cnt_i,
    input  logic                   run_i,
    // Mismatches and comparisons so far
    output longint                 err_o,
    output longint                 cmp_o
);

  logic signed [IN_W-1:0] x;
  logic        [SelW-1:0] sel;
  logic signed [OutW-1:0] y;
  logic                   y_valid;
  longint                 exp_q   [LAT];
  logic        [ LAT-1:0] chk_q;
  logic signed [IN_W-1:0] x_q     [LAT];

  assign x   = cnt_i[IN_W-1:0];
  assign sel = (NSEL > 1) ? cnt_i[IN_W+:SelW] : '0;

  vtm_qr_csd #(
      .IN_W  (IN_W),
      .NSEL  (NSEL),
      .CONSTS(CONSTS),
      .PC    (PC),
      .SHIFT (SHIFT),
      .LAT   (LAT),
      .ACC_W (ACC_W),
      .ADD_BK(ADD_BK)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (run_i),
      .in_x_i     (x),
      .sel_i      (sel),
      .out_valid_o(y_valid),
      .out_y_o    (y)
  );

  function automatic longint formula(input longint xv, input int unsigned s);
    longint acc;
    acc = 0;
    for (int unsigned k = 0; k < CSD_DIGITS; k++) begin
      if (CONSTS[s][k].used) begin
        if (CONSTS[s][k].neg) begin
          acc = acc - (xv <<< (PC - 32'(CONSTS[s][k].pos)));
        end else begin
          acc = acc + (xv <<< (PC - 32'(CONSTS[s][k].pos)));
        end
      end
    end
    return (acc + (longint'(1) <<< (SHIFT - 1))) >>> SHIFT;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chk_q <= '0;
      err_o <= 0;
      cmp_o <= 0;
    end else begin
      chk_q    <= LAT'({chk_q, run_i && (32'(sel) < NSEL)});
      exp_q[0] <= (32'(sel) < NSEL) ? formula(longint'(x), 32'(sel)) : 0;
      x_q[0]   <= x;
      for (int unsigned l = 1; l < LAT; l++) begin
        exp_q[l] <= exp_q[l-1];
        x_q[l]   <= x_q[l-1];
      end
      if (chk_q[LAT-1]) begin
        cmp_o <= cmp_o + 1;
        if (!y_valid || (y != OutW'(exp_q[LAT-1]))) begin
          if (err_o < 4) begin
            $display("tb_qr_csd: %m: x = %0d: result %0d, expected %0d", x_q[LAT-1], y,
                     OutW'(exp_q[LAT-1]));
          end
          err_o <= err_o + 1;
        end
      end
    end
  end

endmodule
