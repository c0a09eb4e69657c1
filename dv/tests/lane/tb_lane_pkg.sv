// tb_lane_pkg: classes of the vtm_lane unit testbench and the DPI import of the detection
// reference model (dv/model/vtm_model.h, vtm_model_detect).
// Function: one class per included file: item, observation, stimulus, credit driver, kill-mask
//   driver, output monitor with back-pressure, scoreboard, environment, test; and the tie
//   counters that the bound sorter monitors (tb_lane_tie_mon) increment.
// Latency: none (package).
// Handshakes: see tb_lane_if.
package tb_lane_pkg;
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_llr_pkg::*;

  localparam int unsigned R_INTS = NT_MAX * NT_MAX * 2;
  localparam int unsigned Z_INTS = NT_MAX * 2;
  localparam int unsigned SURV_STRIDE = 2 * NT_MAX + 1;
  localparam int unsigned SURV_INTS = K_LIMIT * SURV_STRIDE;

  // Insertions into a level-stage or last-level insertion sorter (vtm_kb_sorter) whose PED
  // equals the PED of an entry of the same vector already in the list; counted by every bound
  // tb_lane_tie_mon.
  longint unsigned sorter_ties = 0;
  longint unsigned sorter_inserts = 0;

  // Bit-true model of one vector (doc/spec/detect.rst, section "Reference model").
  import "DPI-C" function int vtm_model_detect(
    input int nt,
    input int modu,
    input int k,
    input int scale,
    input int clip,
    input int llr_inv,
    input int r[R_INTS],
    input int z[Z_INTS],
    output int llr[LLR_PER_VEC_MAX],
    output int surv[SURV_INTS],
    output int counts[2]
  );

  `include "lane_item.svh"
  `include "lane_obs.svh"
  `include "lane_stim.svh"
  `include "lane_driver.svh"
  `include "lane_kill_driver.svh"
  `include "lane_monitor.svh"
  `include "lane_scoreboard.svh"
  `include "lane_env.svh"
  `include "lane_test.svh"
endpackage
