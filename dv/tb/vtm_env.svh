// vtm_env: builds and connects the environment's components and drives the resets.
class vtm_env;
  vtm_tb_cfg cfg;
  virtual vtm_axi_if axi_vif;
  virtual vtm_apb_if apb_vif;
  virtual vtm_irq_if irq_vif;
  virtual vtm_ctl_if ctl;
  vtm_axi_mem mem;
  vtm_axi_slave slave;
  vtm_axi_monitor axmon;
  vtm_apb_driver apb;
  vtm_apb_monitor apbmon;
  vtm_irq_monitor irqmon;
  vtm_coverage cov;
  vtm_scoreboard sb;
  vtm_reg_driver regs;
  vtm_mem_alloc alloc;
  vtm_job_seq seq;
  vtm_rec_monitor recmon;

  function new(vtm_tb_cfg cfg_i, virtual vtm_axi_if axi_i, virtual vtm_apb_if apb_i,
               virtual vtm_irq_if irq_i, virtual vtm_ctl_if ctl_i);
    cfg = cfg_i;
    axi_vif = axi_i;
    apb_vif = apb_i;
    irq_vif = irq_i;
    ctl = ctl_i;
    mem = new();
    slave = new(axi_vif, cfg, mem);
    axmon = new(axi_vif, cfg);
    apb = new(apb_vif, ctl, cfg);
    apbmon = new(apb_vif);
    irqmon = new(irq_vif);
    cov = new();
    sb = new(cfg, mem, axmon, irqmon, cov, ctl);
    regs = new(apb, sb, cfg, irqmon, axmon, cov, ctl);
    alloc = new(64'(cfg.seed) * 64'd31 + 64'd7);
    seq = new(cfg, sb, regs, alloc, cov);
    recmon = new(cfg, ctl);
  endfunction

  task start();
    apb.idle();
    slave.run();
    fork
      axmon.run();
      apbmon.run();
      irqmon.run();
      sb.irq_latency_loop();
      recmon.run();
    join_none
  endtask

  task wait_cycles(longint unsigned n);
    repeat (n) @(ctl.cb);
  endtask

  // Both resets asserted and released together (one reset source), as the integration chapter
  // requires; mid_test: the block loses its state, the model marks what was in flight.
  // The edges are placed 333 ps after a falling core clock edge, where no edge of either clock
  // falls (core edges on whole nanoseconds, APB edges on multiples of 10 ps).
  task reset_dut(int unsigned cycles = 20, bit mid_test = 0);
    @(negedge ctl.clk_i);
    #0.333;
    ctl.rst_n   = 1'b0;
    ctl.presetn = 1'b0;
    if (mid_test) begin
      sb.on_reset();
      regs.on_reset();
    end
    repeat (cycles) @(posedge ctl.pclk_i);
    @(negedge ctl.clk_i);
    #0.333;
    ctl.rst_n   = 1'b1;
    ctl.presetn = 1'b1;
    repeat (4) @(posedge ctl.pclk_i);
    wait_cycles(4);
  endtask

  // The record entries must all be free at the end (every test ends with its rings idle).
  function void final_checks();
    sb.final_check();
    if (recmon.active()) begin
      recmon.check_drained("at the end of the test");
      vtm_tb_report::info($sformatf("record entries: %s", recmon.figures()));
    end
  endfunction
endclass
