// jm_regs_drv.svh: ring register writes as the register file performs them (unit page of
//   vtm_regs, "Writes"; chapter "Registers", ring registers), included in the testbench top.
// Function: each task applies one APB write of a ring register: a refused write (BASE_LO,
//   BASE_HI or SIZE while the ring is active, SIZE below 2, PROD not below SIZE, CTRL with
//   ENABLE = 1 while SIZE is below 2) changes nothing and returns ok = 0. An accepted CTRL write
//   stores ENABLE's effect, STEP_MODE and WEIGHT in the configuration and sends the control
//   pulses (enable_set for ENABLE = 1 with DRAIN, ABORT and STEP 0, enable_clr for ENABLE = 0,
//   drain_req, abort_req, step_req) in the same cycle as the updated configuration, for one
//   cycle; a write without byte 0 (strb0 = 0) changes only WEIGHT and sends no pulse. An
//   accepted SIZE write sets PROD to 0 and sends idx_clr. Values change at the falling clock edge
//   and hold for one full cycle.

function automatic bit ring_active(int r);
  vtm_ring_state_e s;
  s = ring_stat[r].state;
  return s == RING_RUNNING || s == RING_DRAINING || s == RING_ABORTING;
endfunction

task automatic reg_pulse(int r, vtm_ring_cmd_t c);
  ring_cmd[r] = c;
  @(negedge clk);
  ring_cmd[r] = '0;
endtask

task automatic reg_base(int r, addr_t base, output bit ok);
  @(negedge clk);
  ok = !ring_active(r);
  if (ok) ring_cfg[r].base = base[AXI_AW-1:RING_BASE_LSB];
  @(negedge clk);
endtask

task automatic reg_size(int r, int unsigned size, output bit ok);
  vtm_ring_cmd_t c;
  @(negedge clk);
  ok = !ring_active(r) && size >= 2 && size <= 65535;
  if (ok) begin
    ring_cfg[r].size = RING_IDX_W'(size);
    ring_cfg[r].prod = '0;
    c = '0;
    c.idx_clr = 1'b1;
    reg_pulse(r, c);
  end else begin
    @(negedge clk);
  end
endtask

task automatic reg_prod(int r, int unsigned prod, output bit ok);
  @(negedge clk);
  ok = prod < ring_cfg[r].size;
  if (ok) ring_cfg[r].prod = RING_IDX_W'(prod);
  @(negedge clk);
endtask

task automatic reg_ctrl(int r, bit enable, bit drain, bit abort, bit step_mode, bit step,
                        int unsigned weight, output bit ok, input bit strb0 = 1'b1);
  vtm_ring_cmd_t c;
  @(negedge clk);
  ok = !(strb0 && enable && ring_cfg[r].size < 2);
  if (!ok) begin
    @(negedge clk);
    return;
  end
  ring_cfg[r].weight = WEIGHT_W'(weight);
  c = '0;
  if (strb0) begin
    ring_cfg[r].single_step = step_mode;
    c.enable_set = enable && !drain && !abort && !step;
    c.enable_clr = !enable;
    c.drain_req = drain;
    c.abort_req = abort;
    c.step_req = step;
  end
  reg_pulse(r, c);
endtask
