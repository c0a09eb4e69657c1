// tb_dist_pkg: classes of the vtm_rz_dist unit testbench (unit page "vtm_rz_dist (R/z
// distributor)").
// Function: dist_tile (one dispatched tile with its expected R and z) and dist_knobs (the
//   settings of one test). The reference model, the job-manager, source, lane and reorder
//   models and the checks are in the testbench top, tb_dist.
// Latency: none (package).
package tb_dist_pkg;
  import vtm_pkg::*;

  `include "dist_tile.svh"
  `include "dist_knobs.svh"
endpackage
