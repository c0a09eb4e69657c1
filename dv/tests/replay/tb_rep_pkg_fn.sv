// tb_rep_pkg_fn: unit test of the replay package's run-time z conversion (vtm_rep_pkg::
// rep_conv_z, used by vtm_rep_zcol) against the QR reference model's z_out over DPI.
// Function: every one of the 2^22 working words w is converted by rep_conv_z and by the model;
//   each result must be the model's. Each arm of the conversion (saturation at the largest z,
//   at the smallest z, in range) must be taken by some w, counted from the model's rounded
//   value rs(w, 5) before saturation (Verilator does not count the function's arms that end
//   in a return, so the code coverage figure cannot show them). Prints the counts, then TEST
//   PASSED or TEST FAILED.
// Latency: none (testbench, no clock).
// Handshakes: none.
module tb_rep_pkg_fn;
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;

  import "DPI-C" function int tb_model_z_out(longint w);

  localparam longint WMin = -(longint'(1) <<< (QR_W - 1));
  localparam longint WMax = (longint'(1) <<< (QR_W - 1)) - 1;
  localparam longint ZMax = (longint'(1) <<< (RZ_W - 1)) - 1;
  localparam longint ZMin = -(longint'(1) <<< (RZ_W - 1));

  initial begin
    longint n_hi;
    longint n_lo;
    longint n_in;
    longint n_bad;
    longint rounded;
    int     got;
    int     want;
    n_hi  = 0;
    n_lo  = 0;
    n_in  = 0;
    n_bad = 0;
    for (longint w = WMin; w <= WMax; w++) begin
      got  = int'(rep_conv_z(vtm_qr_w_t'(w)));
      want = tb_model_z_out(w);
      if (got != want) begin
        n_bad++;
        if (n_bad <= 8) $display("tb_rep_pkg_fn: w %0d: rep_conv_z %0d, model %0d", w, got, want);
      end
      rounded = (w + (longint'(1) <<< (QR_Z_SHIFT - 1))) >>> QR_Z_SHIFT;
      if (rounded > ZMax) n_hi++;
      else if (rounded < ZMin) n_lo++;
      else n_in++;
    end
    $display("tb_rep_pkg_fn: %0d words, %0d wrong; saturated high %0d, low %0d, in range %0d",
             WMax - WMin + 1, n_bad, n_hi, n_lo, n_in);
    if ((n_bad == 0) && (n_hi > 0) && (n_lo > 0) && (n_in > 0)) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1, "tb_rep_pkg_fn: results differ from the model or an arm was not taken");
    end
    $finish;
  end
endmodule
