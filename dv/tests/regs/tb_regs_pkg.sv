// tb_regs_pkg: classes of the register-file and APB-crossing unit testbench (tb_regs).
// Function: the reference model of the register map below 0x400 (regs_model), written from
//   doc/registers.rst; the transfer record of the testbench's APB requester.
// Latency: none (package).
// Handshakes: none.
package tb_regs_pkg;
  import vtm_pkg::*;
  import vtm_regs_pkg::*;

  // One APB transfer as the requester issues it; gap: idle APB cycles before its setup phase.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    logic [2:0]  prot;
    int unsigned gap;
    int unsigned id;
  } apb_xfer_t;

  `include "regs_model.svh"

endpackage
