// tb_tilebuf_pkg: classes of the vtm_tile_buf unit testbench.
// Function: one class per included file: tile (kind, sizes, slot contents, read plan, expected
//   schedule), burst, read driver, command driver, output items and monitors of the QR and
//   replay ports, scoreboard, environment, tests. The expected element order is written from the
//   specification of the input schedule (the thesis "VLSI Implementation of Digital Signal
//   Processing Algorithms for MIMO Detection and Channel Pre-Processing", Appendix C, Table
//   C.1, generalised) and of the slot layout, not from the RTL.
// Latency: none (package).
// Handshakes: see tb_tilebuf_if.
package tb_tilebuf_pkg;
  import vtm_pkg::*;

  typedef class tilebuf_tile;

  // A random tile header; the tile sets kind, sizes and nvec.
  function automatic vtm_tile_hdr_t tb_tilebuf_rand_hdr();
    logic [127:0] r;
    r = {$urandom, $urandom, $urandom, $urandom};
    return r[$bits(vtm_tile_hdr_t)-1:0];
  endfunction

  `include "tilebuf_burst.svh"
  `include "tilebuf_tile.svh"
  `include "tilebuf_rd_driver.svh"
  `include "tilebuf_cmd_driver.svh"
  `include "tilebuf_out_item.svh"
  `include "tilebuf_monitor.svh"
  `include "tilebuf_rep_item.svh"
  `include "tilebuf_rep_monitor.svh"
  `include "tilebuf_scoreboard.svh"
  `include "tilebuf_env.svh"
  `include "tilebuf_test_base.svh"
  `include "tilebuf_test_func.svh"
  `include "tilebuf_test_perf.svh"
  `include "tilebuf_test_reset.svh"
  `include "tilebuf_test_mixed.svh"
endpackage
