// vtm_regs_chk: assertions for vtm_regs, bound into every instance (bind below).
// Function: an errored response carries read data 0; the ring control pulses are single-cycle
//   and enable_set / enable_clr are exclusive; enable_set, the start command, never comes with
//   drain_req, abort_req or step_req (the ring controller's proof assumes this); PROD stays below
//   SIZE (or both are 0); every interrupt output is the registered AND of its status and enable
//   bits.
module vtm_regs_chk
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 8
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          cdc_regs_req_valid_i,
    input vtm_reg_rsp_t                  regs_cdc_rsp_o,
    input vtm_ring_cfg_t [NUM_RINGS-1:0] regs_jm_ring_cfg_o,
    input vtm_ring_cmd_t [NUM_RINGS-1:0] regs_jm_ring_cmd_o,
    input logic          [  IRQ_NUM-1:0] irq_status_q,
    input logic          [  IRQ_NUM-1:0] irq_enable_q,
    input logic                          irq_done_o,
    input logic                          irq_error_o,
    input logic                          irq_cnt_ovf_o,
    input logic                          irq_trace_full_o
);

  a_err_data_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cdc_regs_req_valid_i |=> !regs_cdc_rsp_o.slverr || (regs_cdc_rsp_o.rdata == '0))
  else $error("%m: error response with read data");

  a_irq_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      1'b1 |=> {irq_trace_full_o, irq_cnt_ovf_o, irq_error_o, irq_done_o} ==
      $past(
      irq_status_q & irq_enable_q
  ))
  else $error("%m: interrupt outputs do not follow status and enable");

  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_ring
    a_enable_excl :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(regs_jm_ring_cmd_o[r].enable_set && regs_jm_ring_cmd_o[r].enable_clr))
    else $error("%m: ring %0d enable set and clear together", r);

    a_start_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(regs_jm_ring_cmd_o[r].enable_set && (regs_jm_ring_cmd_o[r].drain_req ||
          regs_jm_ring_cmd_o[r].abort_req || regs_jm_ring_cmd_o[r].step_req)))
    else $error("%m: ring %0d start command with DRAIN, ABORT or STEP", r);

    a_cmd_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (regs_jm_ring_cmd_o[r] != '0) |=> (regs_jm_ring_cmd_o[r] == '0))
    else $error("%m: ring %0d control pulse longer than one cycle", r);

    a_prod_below_size :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (regs_jm_ring_cfg_o[r].prod < regs_jm_ring_cfg_o[r].size) ||
        ((regs_jm_ring_cfg_o[r].prod == '0) && (regs_jm_ring_cfg_o[r].size == '0)))
    else $error("%m: ring %0d PROD not below SIZE", r);
  end

endmodule

bind vtm_regs vtm_regs_chk #(
    .NUM_RINGS(NUM_RINGS)
) u_vtm_regs_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cdc_regs_req_valid_i(cdc_regs_req_valid_i),
    .regs_cdc_rsp_o      (regs_cdc_rsp_o),
    .regs_jm_ring_cfg_o  (regs_jm_ring_cfg_o),
    .regs_jm_ring_cmd_o  (regs_jm_ring_cmd_o),
    .irq_status_q        (irq_status_q),
    .irq_enable_q        (irq_enable_q),
    .irq_done_o          (irq_done_o),
    .irq_error_o         (irq_error_o),
    .irq_cnt_ovf_o       (irq_cnt_ovf_o),
    .irq_trace_full_o    (irq_trace_full_o)
);
