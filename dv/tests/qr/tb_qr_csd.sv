// tb_qr_csd: exhaustive test of vtm_qr_csd (canonical-signed-digit multiplication with round
//   half up) in every configuration the QR engine and the rotation replay instantiate: the gain
//   compensation by K2, K3 and K4 / K2 (C words, 24 bits, the processors' one-stage form), the
//   replay's K2 / unity (23-bit words) and unity / K2 / K3 / K4 selections (C words) and its K2
//   alone (23 bits), one stage on an accumulator of IN_W + PC bits with the Brent-Kung adder and
//   the unity bypass, and the R normalisation by the four constellation constants (W words, 22
//   bits, shift PC + 5, two stages). Every input code with every select is compared with the
//   specification's csd formula (tb_qr_csd_one). Prints TEST PASSED or TEST FAILED; a failure
//   ends the run with a non-zero exit status.
// Latency: 2^26 + a few cycles (the widest configuration's codes).
// Handshakes: none.
module tb_qr_csd;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;

  localparam int unsigned Configs = 7;
  localparam int unsigned CntW = 26;
  localparam vtm_qr_csd_t [1:0] K4K2 = {QR_CSD_K4, QR_CSD_K2};
  localparam vtm_qr_csd_t [1:0] K2One = {QR_CSD_K2, REP_CSD_ONE};
  localparam vtm_qr_csd_t [3:0] KRe = {QR_CSD_K4, QR_CSD_K3, QR_CSD_K2, REP_CSD_ONE};
  localparam vtm_qr_csd_t [3:0] KNorm = {
    QR_CSD_NORM[3], QR_CSD_NORM[2], QR_CSD_NORM[1], QR_CSD_NORM[0]
  };

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic   [CntW:0] cnt = '0;
  logic            run;
  longint          err          [Configs];
  longint          cmp          [Configs];
  // Codes each configuration has (input word and select bits), for the coverage check.
  localparam longint Codes[Configs] = '{
      64'd1 << 24,
      64'd1 << 24,
      64'd1 << 25,
      64'd1 << 24,
      64'd1 << 26,
      64'd1 << 24,
      64'd1 << 23
  };

  always #1 clk = ~clk;

  assign run = rst_n && !cnt[CntW];

  tb_qr_csd_one #(
      .IN_W(24),
      .NSEL(1),
      .CONSTS(QR_CSD_K2),
      .PC(QR_CSD_K2_P),
      .SHIFT(QR_CSD_K2_P),
      .LAT(1)
  ) u_k2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cnt_i (cnt[23:0]),
      .run_i (run && (cnt < Codes[0])),
      .err_o (err[0]),
      .cmp_o (cmp[0])
  );
  tb_qr_csd_one #(
      .IN_W(24),
      .NSEL(1),
      .CONSTS(QR_CSD_K3),
      .PC(QR_CSD_K3_P),
      .SHIFT(QR_CSD_K3_P),
      .LAT(1)
  ) u_k3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cnt_i (cnt[23:0]),
      .run_i (run && (cnt < Codes[1])),
      .err_o (err[1]),
      .cmp_o (cmp[1])
  );
  tb_qr_csd_one #(
      .IN_W(24),
      .NSEL(2),
      .CONSTS(K4K2),
      .PC(QR_CSD_K4_P),
      .SHIFT(QR_CSD_K4_P),
      .LAT(1)
  ) u_k4k2 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cnt_i (cnt[24:0]),
      .run_i (run && (cnt < Codes[2])),
      .err_o (err[2]),
      .cmp_o (cmp[2])
  );
  tb_qr_csd_one #(
      .IN_W(REP_C2D),
      .NSEL(2),
      .CONSTS(K2One),
      .PC(QR_CSD_K2_P),
      .SHIFT(QR_CSD_K2_P),
      .LAT(1),
      .ACC_W(REP_C2D + QR_CSD_K2_P),
      .ADD_BK(1'b1)
  ) u_k2one (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cnt_i (cnt[23:0]),
      .run_i (run && (cnt < Codes[3])),
      .err_o (err[3]),
      .cmp_o (cmp[3])
  );
  tb_qr_csd_one #(
      .IN_W(24),
      .NSEL(4),
      .CONSTS(KRe),
      .PC(QR_CSD_K4_P),
      .SHIFT(QR_CSD_K4_P),
      .LAT(1),
      .ACC_W(24 + QR_CSD_K4_P),
      .ADD_BK(1'b1)
  ) u_kre (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cnt_i (cnt[25:0]),
      .run_i (run && (cnt < Codes[4])),
      .err_o (err[4]),
      .cmp_o (cmp[4])
  );
  tb_qr_csd_one #(
      .IN_W(QR_W),
      .NSEL(4),
      .CONSTS(KNorm),
      .PC(QR_CSD_NORM_P),
      .SHIFT(QR_CSD_NORM_P + 5)
  ) u_norm (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cnt_i (cnt[23:0]),
      .run_i (run && (cnt < Codes[5])),
      .err_o (err[5]),
      .cmp_o (cmp[5])
  );
  tb_qr_csd_one #(
      .IN_W(REP_C2D),
      .NSEL(1),
      .CONSTS(QR_CSD_K2),
      .PC(QR_CSD_K2_P),
      .SHIFT(QR_CSD_K2_P),
      .LAT(1),
      .ACC_W(REP_C2D + QR_CSD_K2_P),
      .ADD_BK(1'b1)
  ) u_k2bk (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cnt_i (cnt[23:0]),
      .run_i (run && (cnt < Codes[6])),
      .err_o (err[6]),
      .cmp_o (cmp[6])
  );

  initial begin
    bit fail;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!cnt[CntW]) begin
      @(posedge clk);
      cnt <= cnt + 1'b1;
    end
    repeat (6) @(posedge clk);
    fail = 1'b0;
    for (int unsigned c = 0; c < Configs; c++) begin
      $display("tb_qr_csd: configuration %0d: %0d results compared, %0d mismatches", c, cmp[c],
               err[c]);
      // Every code compared once (the selects at or above NSEL have no constant).
      if ((err[c] != 0) || (cmp[c] == 0)) fail = 1'b1;
    end
    if ((cmp[0] != Codes[0]) || (cmp[1] != Codes[1]) || (cmp[2] != Codes[2]) ||
        (cmp[3] != Codes[3]) || (cmp[4] != Codes[4]) || (cmp[5] != Codes[5]) ||
        (cmp[6] != Codes[6])) begin
      $display("tb_qr_csd: not every code was compared");
      fail = 1'b1;
    end
    if (fail) begin
      $display("TEST FAILED");
      $fatal(1, "tb_qr_csd: mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
