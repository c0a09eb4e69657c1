// tb_rddma_pkg: the classes of the read DMA unit testbench.
package tb_rddma_pkg;
  import vtm_pkg::*;

  `include "rddma_rng.svh"
  `include "rddma_cfg.svh"
  `include "rddma_mem.svh"
  `include "rddma_cmd.svh"
  `include "rddma_burst.svh"
  `include "rddma_beat.svh"
  `include "rddma_ref.svh"
  `include "rddma_slave.svh"
  `include "rddma_driver.svh"
  `include "rddma_sb.svh"
  `include "rddma_test.svh"
endpackage
