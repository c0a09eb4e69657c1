// top_irq_mask: IRQ_ENABLE masks the interrupt outputs, not the status (register chapter,
// IRQ_STATUS and IRQ_ENABLE: each output is a register of IRQ_STATUS[i] and IRQ_ENABLE[i]).
// Ring 0 runs jobs with "interrupt on done", ring 1 (ring 0 where there is one ring) a job and
// then a descriptor that breaks a validation rule (the ring halts: JOB_ERR).
// - Part 1: IRQ_ENABLE 0; completion by polling. irq_done_o and irq_error_o must stay low in
//   every core cycle from 64 cycles after the IRQ_ENABLE write on; IRQ_STATUS, RING_DONE and
//   RING_ERR against the model; the register driver's checkpoint checks each output against
//   IRQ_STATUS and IRQ_ENABLE.
// - Part 2: the same traffic with IRQ_ENABLE 0, both status bits left pending; then IRQ_ENABLE
//   0b01: irq_done_o must rise within 64 cycles of the write and irq_error_o stay low;
//   0b11: irq_error_o rises as well; 0b10: irq_done_o falls within 64 cycles, irq_error_o stays
//   high; then the checkpoint (status against the model, outputs against status and enable).
// The bad descriptor is repaired and its ring enabled again after each part; every job is
// compared with the model. Fixed seed.
class top_irq_mask extends vtm_test_base;
  localparam int unsigned Window = 64;  // core cycles from an IRQ_ENABLE write to the output
  bit mask_watch;  // both outputs must be low
  int unsigned n_high;  // cycles with an output high while watched
  int unsigned n_jobs;
  int unsigned err_ring;

  function new(vtm_env env_i);
    super.new("top_irq_mask", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 1_500_000;
  endfunction

  task watch();
    forever begin
      @(negedge env.ctl.clk_i);
      if (mask_watch && (env.irq_vif.irq_done !== 1'b0 || env.irq_vif.irq_error !== 1'b0)) n_high++;
    end
  endtask

  function vtm_job mkjob(int unsigned count);
    vtm_job j;
    j = env.seq.new_job();
    j.want_count = count;
    j.want_g = 2;
    j.want_flags = 3;
    env.seq.rand_job(j);
    env.seq.place(j);
    n_jobs++;
    return j;
  endfunction

  // Jobs on ring 0 and, on err_ring, a good job then one that breaks a rule. Returns the bad
  // job and its ring entry.
  task traffic(int unsigned rule, output vtm_job bad, output int unsigned bad_pos);
    vtm_job q0[$];
    vtm_job q1[$];
    for (int n = 0; n < 3; n++) q0.push_back(mkjob(12));
    if (err_ring != 0) env.seq.submit(0, q0);
    q1.push_back(mkjob(10));
    bad = mkjob(6);
    void'(bad.break_rule(rule, rule, cfg.k_max, cfg.mod_max));
    env.cov.sample_bad(rule);
    env.cov.sample_err(2, 2);
    q1.push_back(bad);
    if (err_ring == 0) begin
      foreach (q1[i]) q0.push_back(q1[i]);
      bad_pos = (env.regs.ring_prod[0] + q0.size() - 1) % env.regs.ring_size[0];
      env.seq.submit(0, q0);
    end else begin
      bad_pos = (env.regs.ring_prod[err_ring] + 1) % env.regs.ring_size[err_ring];
      env.seq.submit(err_ring, q1);
    end
  endtask

  task repair(vtm_job bad, int unsigned pos);
    bad.clear_overrides();
    env.regs.write_desc(err_ring, pos, bad);
    env.regs.ring_enable(err_ring);
  endtask

  // Wait up to Window cycles for the output (0 done, 1 error) to read want; returns the cycles.
  task wait_pin(int which, bit want, string what);
    int unsigned n;
    bit v;
    n = 0;
    do begin
      @(negedge env.ctl.clk_i);
      v = (which == 0) ? (env.irq_vif.irq_done === 1'b1) : (env.irq_vif.irq_error === 1'b1);
      n++;
    end while (v != want && n < Window);
    vtm_tb_report::check(v == want, $sformatf(
                         "%s: %s not %0d within %0d cycles of the IRQ_ENABLE write",
                         what,
                         which == 0 ? "irq_done_o" : "irq_error_o",
                         want,
                         Window
                         ));
    vtm_tb_report::info(
        $sformatf(
        "%s: %s reads %0d after %0d cycles", what, which == 0 ? "irq_done_o" : "irq_error_o", v, n
        ));
  endtask

  function bit pin(int which);
    return (which == 0) ? (env.irq_vif.irq_done === 1'b1) : (env.irq_vif.irq_error === 1'b1);
  endfunction

  virtual task body();
    vtm_job bad;
    int unsigned pos;
    bit [31:0] st;
    bit [RINGS_LIMIT-1:0] mask;
    err_ring = (cfg.num_rings > 1) ? 1 : 0;
    mask = (cfg.num_rings > 1) ? 8'h03 : 8'h01;
    n_jobs = 0;
    n_high = 0;
    fork
      watch();
    join_none
    for (int r = 0; r < int'(cfg.num_rings) && r < 2; r++) new_ring(r, 8);
    // Part 1: masked, by polling.
    env.regs.set_irq_enable(4'b0000);
    repeat (Window) @(env.ctl.cb);
    mask_watch = 1'b1;
    traffic(1, bad, pos);
    env.regs.wait_rings(mask, 1'b0, 400_000);
    env.regs.rd(REG_IRQ_STATUS, st);
    vtm_tb_report::check(st[IRQ_JOB_DONE] && st[IRQ_JOB_ERR], $sformatf(
                         "masked: IRQ_STATUS 0x%08h, expected JOB_DONE and JOB_ERR set", st));
    env.regs.checkpoint(mask);
    mask_watch = 1'b0;
    vtm_tb_report::check(
        n_high == 0, $sformatf(
        "masked: an interrupt output was high in %0d cycles with IRQ_ENABLE 0", n_high));
    repair(bad, pos);
    env.regs.wait_rings(mask, 1'b0, 400_000);
    env.regs.checkpoint(mask);
    // Part 2: pending status, then enabled bit by bit.
    n_high = 0;
    mask_watch = 1'b1;
    traffic(4, bad, pos);
    env.regs.wait_rings(mask, 1'b0, 400_000);
    mask_watch = 1'b0;
    vtm_tb_report::check(
        n_high == 0, $sformatf(
        "pending: an interrupt output was high in %0d cycles with IRQ_ENABLE 0", n_high));
    env.regs.rd(REG_IRQ_STATUS, st);
    vtm_tb_report::check(st[IRQ_JOB_DONE] && st[IRQ_JOB_ERR], $sformatf(
                         "pending: IRQ_STATUS 0x%08h, expected JOB_DONE and JOB_ERR set", st));
    env.regs.set_irq_enable(4'b0001);
    wait_pin(0, 1'b1, "enable 0b01");
    vtm_tb_report::check(!pin(1), "enable 0b01: irq_error_o high");
    env.regs.set_irq_enable(4'b0011);
    wait_pin(1, 1'b1, "enable 0b11");
    vtm_tb_report::check(pin(0), "enable 0b11: irq_done_o low");
    env.regs.set_irq_enable(4'b0010);
    wait_pin(0, 1'b0, "enable 0b10");
    vtm_tb_report::check(pin(1), "enable 0b10: irq_error_o low");
    env.regs.checkpoint(mask);
    repair(bad, pos);
    env.regs.set_irq_enable(4'b0011);
    finish_rings(mask);
    min_jobs = n_jobs;
    vtm_tb_report::info($sformatf("irq mask: %0d jobs", n_jobs));
  endtask
endclass
