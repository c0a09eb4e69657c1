// tb_lane_pkg: classes of the vtm_lane unit testbench and the DPI import of the detection
// reference model (dv/model/vtm_model.h, vtm_model_detect).
// Function: one class per included file: item, observation, stimulus, credit driver, kill-mask
//   driver, output monitor with back-pressure, path scoreboard, scoreboard, environment, test;
//   the tie counters that the bound sorter monitors (tb_lane_tie_mon) increment; and the path
//   queues that the monitors bound to the level stages' ports (tb_lane_kb_mon) fill.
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
  // Path lists of every level from vtm_model_detect_levels (dv/model/vtm_model_det.h): one path
  // is SURV_STRIDE ints (symbols of levels 1 .. 2 NT_MAX, PED).
  localparam int unsigned DP_LEVEL_MAX = K_LIMIT - 1;
  localparam int unsigned EXP_MAX = 2 * K_LIMIT - 1;
  localparam int unsigned LV_KB_INTS = LEVELS_MAX * K_LIMIT * SURV_STRIDE;
  localparam int unsigned LV_DP_INTS = LEVELS_MAX * DP_LEVEL_MAX * SURV_STRIDE;
  localparam int unsigned LV_EXP_INTS = EXP_MAX * SURV_STRIDE;

  // Insertions into a level-stage or last-level insertion sorter (vtm_kb_sorter) whose PED
  // equals the PED of an entry of the same vector already in the list; counted by every bound
  // tb_lane_tie_mon.
  longint unsigned sorter_ties = 0;
  longint unsigned sorter_inserts = 0;

  // Paths that leave each level stage st (index of vtm_kb_level's ST): its K-Best paths
  // (dn_kb_*) and its discarded paths to the DP unit (lvl_dp_dp_*), in transfer order, appended
  // by the bound tb_lane_kb_mon and taken by lane_path_sb. kb_mons counts the bound monitors.
  vtm_lane_kb_t kb_obs[KB_STAGES][$];
  vtm_lane_dp_t dp_obs[KB_STAGES][$];
  int unsigned kb_mons = 0;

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

  // Path lists of every level of one vector (doc/spec/detect.rst, sections "K-Best
  // selection", "Discarded-path unit", "Last-level and LLR unit").
  import "DPI-C" function int vtm_model_detect_levels(
    input int nt,
    input int modu,
    input int k,
    input int r[R_INTS],
    input int z[Z_INTS],
    output int kb[LV_KB_INTS],
    output int kb_cnt[LEVELS_MAX],
    output int dp[LV_DP_INTS],
    output int dp_cnt[LEVELS_MAX],
    output int lexp[LV_EXP_INTS],
    output int lexp_cnt
  );

  `include "lane_item.svh"
  `include "lane_obs.svh"
  `include "lane_stim.svh"
  `include "lane_driver.svh"
  `include "lane_kill_driver.svh"
  `include "lane_monitor.svh"
  `include "lane_path_sb.svh"
  `include "lane_scoreboard.svh"
  `include "lane_env.svh"
  `include "lane_test.svh"
endpackage
