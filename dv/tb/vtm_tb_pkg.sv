// vtm_tb_pkg: top-level verification environment of the block (one class per file, included
// here): AXI4 memory with its monitor, APB4 requester and monitor, interrupt monitor,
// register-level driver and its debug-window access, the testbench's AXI counts for the
// performance counters, job items and sequences, scoreboard against the transaction model
// (DPI-C), coverage, the record-entry monitor (through the bound probes of vtm_probe_pkg),
// environment and the test base class.
package vtm_tb_pkg;
  import vtm_pkg::*;

  `include "vtm_model_sys_dpi.svh"

  typedef bit [AXI_AW-1:0] vtm_addr_t;

  // Error window of the AXI memory: dir 0 read, 1 write; resp SLVERR or DECERR.
  typedef struct {
    vtm_addr_t base;
    longint unsigned size;
    bit dir;
    bit [1:0] resp;
  } vtm_err_win_t;

  // Expected-memory flags of the model (vtm_model_sys.h).
  localparam int SYS_EXP_VALUE = 0;
  localparam int SYS_EXP_DC = 1;
  localparam int SYS_ERRADDR_EXACT = 0;
  localparam int SYS_ERRADDR_RD_BURST = 1;
  localparam int SYS_ERRADDR_WR_BURST = 2;
  localparam int SYS_EVT_NO = 0;
  localparam int SYS_EVT_YES = 1;
  localparam int SYS_EVT_EITHER = 2;

  `include "vtm_tb_report.svh"
  `include "vtm_rng.svh"
  `include "vtm_tb_cfg.svh"
  `include "vtm_axi_mem.svh"
  `include "vtm_axi_burst.svh"
  `include "vtm_axi_slave.svh"
  `include "vtm_axi_monitor.svh"
  `include "vtm_dbg_axi_ref.svh"
  `include "vtm_apb_driver.svh"
  `include "vtm_apb_monitor.svh"
  `include "vtm_irq_monitor.svh"
  `include "vtm_mimo_gen.svh"
  `include "vtm_job.svh"
  `include "vtm_mem_alloc.svh"
  `include "vtm_coverage.svh"
  `include "vtm_scoreboard.svh"
  `include "vtm_reg_driver.svh"
  `include "vtm_dbg_regs.svh"
  `include "vtm_job_seq.svh"
  `include "vtm_rec_monitor.svh"
  `include "vtm_env.svh"
  `include "vtm_test_base.svh"
endpackage
