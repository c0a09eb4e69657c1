// tb_replay_pkg: classes of the vtm_rot_replay unit testbench and the DPI imports of the QR
// reference model (vtm_model_qr, vtm_model_replay: C interface of the reference model).
// Function: one class per included file: group (H, y, record and expected z), vector item,
//   stimulus, ready pattern, record and y drivers, job-manager model (record entries,
//   generation bits, tile dispatch), output item and monitor, scoreboard, environment, tests.
//   Expected values come from the reference model only.
// Latency: none (package).
// Handshakes: see tb_replay_if.
package tb_replay_pkg;
  import vtm_pkg::*;

  localparam int unsigned H_INTS = NR_MAX * NT_MAX * 2;
  localparam int unsigned Y_INTS = Y_PER_TILE * NR_MAX * 2;
  localparam int unsigned R_INTS = NT_MAX * NT_MAX * 2;
  localparam int unsigned Z_INTS = Y_PER_TILE * NT_MAX * 2;
  localparam int unsigned YV_INTS = NR_MAX * 2;  // one y vector
  localparam int unsigned ZV_INTS = NT_MAX * 2;  // one z vector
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

  // Rotation replay of one y vector with a record of vtm_model_qr.
  import "DPI-C" function int vtm_model_replay(
    input int nr,
    input int nt,
    input int dirrec[DIRREC_WORDS],
    input int y[YV_INTS],
    output int z[ZV_INTS]
  );

  // A random tile header; the caller sets kind, sizes, nvec, group fields.
  function automatic vtm_tile_hdr_t tb_replay_rand_hdr();
    logic [127:0] r;
    r = {$urandom, $urandom, $urandom, $urandom};
    return r[$bits(vtm_tile_hdr_t)-1:0];
  endfunction

  typedef class rep_group;

  `include "rep_vec.svh"
  `include "rep_group.svh"
  `include "rep_stim.svh"
  `include "rep_ready_gen.svh"
  `include "rep_rec_driver.svh"
  `include "rep_y_driver.svh"
  `include "rep_jm.svh"
  `include "rep_out_item.svh"
  `include "rep_out_monitor.svh"
  `include "rep_scoreboard.svh"
  `include "rep_env.svh"
  `include "rep_test_base.svh"
  `include "rep_test_directed.svh"
  `include "rep_test_random.svh"
  `include "rep_test_late.svh"
  `include "rep_test_gen.svh"
  `include "rep_test_stall.svh"
  `include "rep_test_reset.svh"
  `include "rep_test_perf.svh"
endpackage
