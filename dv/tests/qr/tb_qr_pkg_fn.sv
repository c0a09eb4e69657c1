// tb_qr_pkg_fn: unit test of the QR package's saturation of a CORDIC word to a working word
// (vtm_qr_pkg::qr_sat_w, used by the processors) against the QR reference model's sat over DPI.
// Function: every one of the 2^24 CORDIC words x is saturated by qr_sat_w and by the model to
//   QR_W bits; each result must be the model's. Each arm (in range, saturated high, saturated
//   low) must be taken by some x, counted from x itself (Verilator does not count the
//   function's arm that ends in a return, so the code coverage figure cannot show it). Prints
//   the counts, then TEST PASSED or TEST FAILED.
// Latency: none (testbench, no clock).
// Handshakes: none.
module tb_qr_pkg_fn;
  import vtm_pkg::*;
  import vtm_qr_pkg::*;

  import "DPI-C" function longint tb_model_sat(
    longint x,
    int bits
  );

  localparam longint CMin = -(longint'(1) <<< (QR_C - 1));
  localparam longint CMax = (longint'(1) <<< (QR_C - 1)) - 1;
  localparam longint WMax = (longint'(1) <<< (QR_W - 1)) - 1;
  localparam longint WMin = -(longint'(1) <<< (QR_W - 1));

  initial begin
    longint n_hi;
    longint n_lo;
    longint n_in;
    longint n_bad;
    longint got;
    longint want;
    n_hi  = 0;
    n_lo  = 0;
    n_in  = 0;
    n_bad = 0;
    for (longint x = CMin; x <= CMax; x++) begin
      got  = longint'(qr_sat_w(vtm_qr_c_t'(x)));
      want = tb_model_sat(x, QR_W);
      if (got != want) begin
        n_bad++;
        if (n_bad <= 8) $display("tb_qr_pkg_fn: x %0d: qr_sat_w %0d, model %0d", x, got, want);
      end
      if (x > WMax) n_hi++;
      else if (x < WMin) n_lo++;
      else n_in++;
    end
    $display("tb_qr_pkg_fn: %0d words, %0d wrong; saturated high %0d, low %0d, in range %0d",
             CMax - CMin + 1, n_bad, n_hi, n_lo, n_in);
    if ((n_bad == 0) && (n_hi > 0) && (n_lo > 0) && (n_in > 0)) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1, "tb_qr_pkg_fn: results differ from the model or an arm was not taken");
    end
    $finish;
  end
endmodule
