// tb_qr_pkg: classes of the vtm_qr_engine unit testbench and the DPI import of the QR reference
// model (vtm_model_qr, C interface of the reference model).
// Function: one class per included file: tile, stimulus, input driver, ready pattern, output
//   items, the two output monitors, scoreboard, environment, tests.
// Latency: none (package).
// Handshakes: see tb_qr_if.
package tb_qr_pkg;
  import vtm_pkg::*;

  localparam int unsigned H_INTS = NR_MAX * NT_MAX * 2;
  localparam int unsigned Y_INTS = Y_PER_TILE * NR_MAX * 2;
  localparam int unsigned R_INTS = NT_MAX * NT_MAX * 2;
  localparam int unsigned Z_INTS = Y_PER_TILE * NT_MAX * 2;
  localparam int unsigned DIRREC_WORDS = 64;
  localparam int unsigned DIRREC_BITS = 554;

  // Bit-true model of one tile (specification chapter "QR decomposition by CORDIC", section
  // "Reference model").
  import "DPI-C" function int vtm_model_qr(
    input int nr,
    input int nt,
    input int modu,
    input int h[H_INTS],
    input int ny,
    input int y[Y_INTS],
    output int r[R_INTS],
    output int z[Z_INTS],
    output int dirrec[DIRREC_WORDS]
  );

  `include "qr_tile.svh"
  `include "qr_stim.svh"
  `include "qr_in_driver.svh"
  `include "qr_ready_gen.svh"
  `include "qr_out_vec.svh"
  `include "qr_out_rec.svh"
  `include "qr_dist_monitor.svh"
  `include "qr_rep_monitor.svh"
  `include "qr_scoreboard.svh"
  `include "qr_env.svh"
  `include "qr_test_base.svh"
  `include "qr_test_directed.svh"
  `include "qr_test_random.svh"
  `include "qr_test_stall.svh"
  `include "qr_test_corner.svh"
  `include "qr_test_perf.svh"
  `include "qr_test_reset.svh"
endpackage
