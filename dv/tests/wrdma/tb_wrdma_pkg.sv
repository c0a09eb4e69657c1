// tb_wrdma_pkg: classes of the vtm_wr_dma unit testbench, one per included file: knobs, vector,
// status request, burst and job records, memory, AXI4 write subordinate, scoreboard (reference
// model and checks), job-manager model, request drivers, AXI monitor, environment and tests.
// The random source (vtm_rng) and the message counter (vtm_tb_report) are the top-level
// environment's, included from dv/tb.
// Latency: none (package).
// Handshakes: see tb_wrdma_if.
package tb_wrdma_pkg;
  import vtm_pkg::*;

  // Kill classification of a vector (wrdma_scoreboard).
  localparam int WV_LIVE = 0;
  localparam int WV_AMBIG = 1;
  localparam int WV_KILLED = 2;
  // Burst kinds, from the bytes it carries.
  localparam int WB_NONE = 0;
  localparam int WB_LLR = 1;
  localparam int WB_STATUS = 2;
  // A kill-mask bit set this many cycles before a vector's handshake must kill it; one changed
  // fewer cycles before leaves the vector open (the unit's reaction time to the level).
  localparam longint unsigned KILL_MARGIN = 2;
  // Cycles an answered LLR burst may wait, once it is the oldest, for its retire.
  localparam longint unsigned RET_LAT_MAX = 32;
  // Cycles without any handshake or pulse, with work left, after which a test stops and fails
  // (reported with what is still open, before the cycle watchdog would end it).
  localparam longint unsigned STALL_CYCLES = 3000;

  typedef class wrdma_job;
  typedef class wrdma_vec;
  typedef class wrdma_status;
  typedef class wrdma_burst;
  typedef class wrdma_scoreboard;
  typedef class wrdma_jm;

  `include "vtm_tb_report.svh"
  `include "vtm_rng.svh"
  `include "wrdma_cfg.svh"
  `include "wrdma_burst.svh"
  `include "wrdma_vec.svh"
  `include "wrdma_status.svh"
  `include "wrdma_job.svh"
  `include "wrdma_mem.svh"
  `include "wrdma_axi_slave.svh"
  `include "wrdma_scoreboard.svh"
  `include "wrdma_vec_driver.svh"
  `include "wrdma_status_driver.svh"
  `include "wrdma_jm.svh"
  `include "wrdma_axi_mon.svh"
  `include "wrdma_env.svh"
  `include "wrdma_test_base.svh"
  `include "wrdma_test_random.svh"
  `include "wrdma_test_axi.svh"
  `include "wrdma_test_status.svh"
  `include "wrdma_test_kill.svh"
  `include "wrdma_test_err.svh"
  `include "wrdma_test_bp.svh"
  `include "wrdma_test_stream.svh"
  `include "wrdma_test_idle.svh"
endpackage
