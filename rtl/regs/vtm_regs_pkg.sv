// vtm_regs_pkg: types of the register request path and of the ring interface between the
//   register file (vtm_regs) and the job manager (vtm_job_mgr).
// Function: the register request and response that vtm_apb_cdc passes to vtm_regs in the core
//   domain; per-ring configuration levels, control pulses, state and interrupt events.
// Latency: none (package).
// Handshakes: vtm_reg_req_t travels with a single-cycle valid; vtm_reg_rsp_t answers it in the
//   next cycle. vtm_ring_cfg_t and vtm_ring_stat_t are levels; vtm_ring_cmd_t and vtm_ring_evt_t
//   are single-cycle pulses.
// Each user of the package uses only some of the constants.
/* verilator lint_off UNUSEDPARAM */
package vtm_regs_pkg;

  import vtm_pkg::*;

  // Ring base addresses are descriptor aligned: bits 5:0 are zero.
  localparam int unsigned RING_BASE_LSB = $clog2(DESC_BYTES);

  localparam int unsigned APB_SW = APB_DW / 8;  // byte strobes of a word

  // Register request in the core domain: address, write flag, write data and the APB4 byte
  // strobes (PSTRB) of a write.
  typedef struct packed {
    logic              write;
    logic [APB_AW-1:0] addr;
    logic [APB_DW-1:0] wdata;
    logic [APB_SW-1:0] strb;   // byte b of wdata is written when strb[b] is set
  } vtm_reg_req_t;

  // Byte mask of a strobe vector: byte b of the result is all ones when strb[b] is set.
  function automatic logic [APB_DW-1:0] vtm_strb_mask(logic [APB_SW-1:0] strb);
    logic [APB_DW-1:0] m;
    for (int unsigned b = 0; b < APB_SW; b++) begin
      m[8*b+:8] = {8{strb[b]}};
    end
    return m;
  endfunction

  // Register response, the cycle after the request.
  typedef struct packed {
    logic [APB_DW-1:0] rdata;   // zero when slverr is set
    logic              slverr;  // unmapped offset, read-only register or refused write
  } vtm_reg_rsp_t;

  // Ring configuration held in the register file (levels).
  typedef struct packed {
    logic [AXI_AW-1:RING_BASE_LSB] base;         // ring base bits 39:6
    logic [RING_IDX_W-1:0]         size;         // descriptors in the ring, 2..65535
    logic [RING_IDX_W-1:0]         prod;         // producer index, 0..size-1
    logic                          single_step;  // CTRL[3]
    logic [WEIGHT_W-1:0]           weight;       // tiles per round-robin turn, 0 counts as 1
    logic                          bw_en;        // BW_RATE[31]: bandwidth regulation on
    logic [BW_RATE_W-1:0]          bw_rate;      // BW_RATE[16:0]: Q1.16 beats per cycle
    logic [BW_BURST_W-1:0]         bw_burst;     // BW_BURST[15:0]: bucket cap in beats
  } vtm_ring_cfg_t;

  // Ring control pulses, one cycle each, from a write of the ring's CTRL register.
  typedef struct packed {
    logic enable_set;  // CTRL written with enable = 1 and drain, abort and step 0: start
    logic enable_clr;  // CTRL written with enable = 0
    logic drain_req;   // CTRL[1] written 1
    logic abort_req;   // CTRL[2] written 1
    logic step_req;    // CTRL[4] written 1
    logic idx_clr;     // SIZE written: CONS and the fetch pointer to 0
  } vtm_ring_cmd_t;

  // Ring state reported by the job manager (levels).
  typedef struct packed {
    vtm_ring_state_e       state;
    logic [RING_IDX_W-1:0] cons;        // index of the next descriptor to complete
    vtm_status_e           err_code;    // status code of the last halt
    logic [AXI_AW-1:0]     err_addr;    // failing address of the last halt
    logic [31:0]           done_count;  // jobs completed, any status, wraps
    logic [BW_LEVEL_W-1:0] bw_level;    // token level, Q16.16 beats (BW_LEVEL)
  } vtm_ring_stat_t;

  // Ring interrupt events, one cycle each.
  typedef struct packed {
    logic job_done;  // a job with the "irq on done" flag completed with ST_OK
    logic job_err;   // the ring reached HALTED, or an abort completed (IRQ_STATUS.JOB_ERR)
  } vtm_ring_evt_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
