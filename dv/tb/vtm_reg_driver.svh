// vtm_reg_driver: software's view of the block, following the programming sequences of the
// chapter "Registers": initialisation, ring set-up, job submission (descriptors into memory,
// then the doorbell), completion by interrupt service or by polling, and the reads of the ring
// registers. Every access checks PSLVERR against what the register map says; every event the
// model needs goes to the scoreboard.
class vtm_reg_driver;
  vtm_apb_driver apb;
  vtm_scoreboard sb;
  vtm_tb_cfg cfg;
  vtm_irq_monitor irqmon;
  vtm_axi_monitor axmon;
  vtm_coverage cov;
  virtual vtm_ctl_if ctl;

  vtm_addr_t ring_base[RINGS_LIMIT];
  int unsigned ring_size[RINGS_LIMIT];
  int unsigned ring_prod[RINGS_LIMIT];
  int unsigned ring_weight[RINGS_LIMIT];
  longint unsigned doorbell_cycle[RINGS_LIMIT];  // core cycle of the last doorbell's setup phase
  int unsigned poll_interval = 400;  // core cycles between polls

  function new(vtm_apb_driver apb_i, vtm_scoreboard sb_i, vtm_tb_cfg cfg_i,
               vtm_irq_monitor irqmon_i, vtm_axi_monitor axmon_i, vtm_coverage cov_i,
               virtual vtm_ctl_if ctl_i);
    apb = apb_i;
    sb = sb_i;
    cfg = cfg_i;
    irqmon = irqmon_i;
    axmon = axmon_i;
    cov = cov_i;
    ctl = ctl_i;
    on_reset();
  endfunction

  function void on_reset();
    foreach (ring_base[i]) begin
      ring_base[i]   = '0;
      ring_size[i]   = 0;
      ring_prod[i]   = 0;
      ring_weight[i] = 1;
    end
  endfunction

  function bit [APB_AW-1:0] rreg(int r, bit [APB_AW-1:0] off);
    return REG_RING_BASE0 + APB_AW'(r * RING_STRIDE) + off;
  endfunction

  task rd(input bit [APB_AW-1:0] a, output bit [31:0] v, input bit exp_err = 0);
    bit err;
    bit ok;
    apb.xfer(1'b0, a, 32'h0, v, err, ok);
    vtm_tb_report::debug($sformatf("APB rd 0x%03h = 0x%08h%s", a, v, err ? " PSLVERR" : ""));
    if (!ok) begin
      vtm_tb_report::error($sformatf("APB read 0x%03h got no response", a));
      return;
    end
    vtm_tb_report::check(err == exp_err, $sformatf(
                         "APB read 0x%03h: PSLVERR %0d, the register map gives %0d", a, err, exp_err
                         ));
    if (err)
      vtm_tb_report::check(v == 0, $sformatf(
                           "APB read 0x%03h: data 0x%08h with PSLVERR, expected 0", a, v));
  endtask

  task wr(input bit [APB_AW-1:0] a, input bit [31:0] v, input bit exp_err = 0);
    bit err;
    bit ok;
    bit [31:0] rdata;
    apb.xfer(1'b1, a, v, rdata, err, ok);
    vtm_tb_report::debug($sformatf("APB wr 0x%03h = 0x%08h%s", a, v, err ? " PSLVERR" : ""));
    if (!ok) begin
      vtm_tb_report::error($sformatf("APB write 0x%03h got no response", a));
      return;
    end
    vtm_tb_report::check(
        err == exp_err, $sformatf(
        "APB write 0x%03h = 0x%08h: PSLVERR %0d, the register map gives %0d", a, v, err, exp_err));
  endtask

  // Write with byte strobes.
  task wr_strb(input bit [APB_AW-1:0] a, input bit [31:0] v, input bit [3:0] strb,
               input bit exp_err = 0);
    bit err;
    bit ok;
    bit [31:0] rdata;
    apb.xfer(1'b1, a, v, rdata, err, ok, strb);
    vtm_tb_report::debug($sformatf(
                         "APB wr 0x%03h = 0x%08h strb %04b%s", a, v, strb, err ? " PSLVERR" : ""));
    if (!ok) begin
      vtm_tb_report::error($sformatf("APB write 0x%03h got no response", a));
      return;
    end
    vtm_tb_report::check(err == exp_err, $sformatf(
                         {
                           "APB write 0x%03h = 0x%08h strb %04b: PSLVERR %0d, ",
                           "the register map gives %0d"
                         },
                         a,
                         v,
                         strb,
                         err,
                         exp_err
                         ));
  endtask

  // Read and compare with an expected value.
  task rd_check(input bit [APB_AW-1:0] a, input bit [31:0] exp, input string name);
    bit [31:0] v;
    rd(a, v);
    vtm_tb_report::check(v == exp, $sformatf(
                         "%s (0x%03h) reads 0x%08h, expected 0x%08h", name, a, v, exp));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Initialisation and reset values
  // ---------------------------------------------------------------------------------------------
  task init_check();
    rd_check(REG_ID, VTM_ID_VALUE, "ID");
    rd_check(REG_VERSION, VTM_VERSION_VALUE, "VERSION");
    rd_check(REG_CONFIG, cfg.config_value(), "CONFIG");
    rd_check(REG_CONFIG2, 32'(cfg.reorder_depth), "CONFIG2");
  endtask

  task reset_values_check();
    rd_check(REG_CTRL, 32'h0, "CTRL");
    rd_check(REG_AXI_ATTR, 32'h0000_0303, "AXI_ATTR");
    rd_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    rd_check(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    rd_check(REG_RING_DONE, 32'h0, "RING_DONE");
    rd_check(REG_RING_ERR, 32'h0, "RING_ERR");
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      for (int off = 0; off <= 'h28; off += 4)
      rd_check(rreg(r, APB_AW'(off)), 32'h0, $sformatf("ring %0d +0x%02h", r, off));
    end
  endtask

  task set_irq_enable(bit [3:0] en);
    // The monitor allows an output from before an enable takes effect until after a disable has.
    irqmon.en = irqmon.en | en;
    wr(REG_IRQ_ENABLE, {28'b0, en});
    sb.irq_enable = en;
    irqmon.en = en;
  endtask

  task set_llr_inv(bit inv);
    wr(REG_CTRL, {31'b0, inv});
    sb.llr_inv = inv;
  endtask

  task set_axi_attr(bit [31:0] v);
    wr(REG_AXI_ATTR, v);
    axmon.set_attr(v);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Rings
  // ---------------------------------------------------------------------------------------------
  task ring_setup(int r, vtm_addr_t base, int unsigned size, int unsigned weight = 1);
    bit [31:0] st;
    bit [31:0] dc;
    rd(rreg(r, RR_STATE), st);
    if (st == RING_RUNNING) begin
      ring_drain(r);
      rd(rreg(r, RR_STATE), st);
    end
    vtm_tb_report::check(st == RING_IDLE || st == RING_STOPPED || st == RING_HALTED, $sformatf(
                         "ring %0d: set-up in state %0d", r, st));
    wr(rreg(r, RR_BASE_LO), {base[31:6], 6'b0});
    wr(rreg(r, RR_BASE_HI), {24'b0, base[39:32]});
    wr(rreg(r, RR_SIZE), 32'(size));
    sb.on_ring_setup(r, base, size);
    rd(rreg(r, RR_DONE_COUNT), dc);
    ring_base[r]   = {base[39:6], 6'b0};
    ring_size[r]   = size;
    ring_prod[r]   = 0;
    ring_weight[r] = weight;
    ring_enable(r);
  endtask

  // Drain sequence of the register chapter, for a ring with no descriptor left.
  task ring_drain(int r, longint unsigned max_cycles = 20_000);
    bit [31:0] st;
    longint unsigned t0;
    rd(rreg(r, RR_STATE), st);
    if (st != RING_RUNNING) return;
    wr(rreg(r, RR_CTRL), {20'b0, 4'(ring_weight[r]), 8'h03});
    sb.on_drain(r);
    t0 = ctl.cycle;
    do begin
      rd(rreg(r, RR_STATE), st);
      cov.sample_state(r, st);
    end while (st != RING_STOPPED && st != RING_HALTED && ctl.cycle - t0 < max_cycles);
    vtm_tb_report::check(
        st == RING_STOPPED, $sformatf(
        "ring %0d: STATE %0d after the drain of an empty ring, expected STOPPED", r, st));
  endtask

  task ring_enable(int r);
    wr(rreg(r, RR_CTRL), {20'b0, 4'(ring_weight[r]), 8'h01});
    sb.on_enable(r);
  endtask

  function vtm_addr_t desc_addr(int r, int unsigned idx);
    return ring_base[r] + vtm_addr_t'(64 * idx);
  endfunction

  // Descriptor of job j at ring entry idx (status word ST_PENDING).
  function void write_desc(int r, int unsigned idx, vtm_job j);
    bit [31:0] w[16];
    j.desc_words(w);
    for (int i = 0; i < 16; i++) sb.mem_write32(desc_addr(r, idx) + vtm_addr_t'(4 * i), w[i]);
    sb.note_job(desc_addr(r, idx), j);
  endfunction

  // Job submission: descriptors at PROD onwards, then one doorbell.
  task submit(int r, vtm_job jobs[$]);
    bit [31:0] cons;
    int unsigned nxt;
    foreach (jobs[i]) begin
      nxt = (ring_prod[r] + 1 == ring_size[r]) ? 0 : ring_prod[r] + 1;
      rd(rreg(r, RR_CONS), cons);
      vtm_tb_report::check(nxt != cons, $sformatf(
                           "ring %0d full: PROD %0d, CONS %0d (test error)", r, ring_prod[r], cons
                           ));
      write_desc(r, ring_prod[r], jobs[i]);
      ring_prod[r] = nxt;
    end
    doorbell(r);
  endtask

  task doorbell(int r);
    wr(rreg(r, RR_PROD), 32'(ring_prod[r]));
    doorbell_cycle[r] = apb.last_setup_cycle;
    sb.on_prod(r, ring_prod[r]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------------------------
  // Interrupt service: clear what was seen, then read DONE_COUNT of the rings that raised it.
  task isr();
    bit [31:0] st;
    bit [31:0] rdone;
    bit [31:0] rerr;
    bit [31:0] dc;
    bit done_pin;
    bit err_pin;
    done_pin = irqmon.done_q;
    err_pin  = irqmon.err_q;
    rd(REG_IRQ_STATUS, st);
    if (done_pin) vtm_tb_report::check(st[IRQ_JOB_DONE], "irq_done_o high, IRQ_STATUS.JOB_DONE 0");
    if (err_pin) vtm_tb_report::check(st[IRQ_JOB_ERR], "irq_error_o high, IRQ_STATUS.JOB_ERR 0");
    if (done_pin) cov.sample_irq(0, sb.irq_enable[IRQ_JOB_DONE]);
    if (err_pin) cov.sample_irq(1, sb.irq_enable[IRQ_JOB_ERR]);
    if (st != 0) wr(REG_IRQ_STATUS, st);
    rd(REG_RING_DONE, rdone);
    if (rdone != 0) wr(REG_RING_DONE, rdone);
    rd(REG_RING_ERR, rerr);
    if (rerr != 0) wr(REG_RING_ERR, rerr);
    sb.observe_irq_regs(st, rdone, rerr);
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      if (rdone[r] || rerr[r]) begin
        rd(rreg(r, RR_DONE_COUNT), dc);
        sb.on_done_count(r, dc);
      end
    end
  endtask

  // Model's prediction of ring r: jobs counted and final state.
  function void model_ring(int r, output int counted, output int state);
    int cons;
    int prod;
    int code;
    longint addr;
    int src;
    int job;
    int dc;
    vtm_sys_ring_get(r, cons, prod, state, code, addr, src, job, dc);
    counted = dc;
  endfunction

  // Wait until every ring in mask has completed what the model predicts (DONE_COUNT) and
  // reached its predicted state, by interrupt service (use_irq) or by polling.
  task wait_rings(bit [RINGS_LIMIT-1:0] mask, bit use_irq, longint unsigned max_cycles);
    longint unsigned t0;
    bit [RINGS_LIMIT-1:0] done;
    bit [31:0] dc;
    bit [31:0] st;
    int m_cnt;
    int m_state;
    t0   = ctl.cycle;
    // Rings at and above NUM_RINGS do not exist: nothing to wait for.
    done = ~mask | ~RINGS_LIMIT'((1 << cfg.num_rings) - 1);
    while (done != '1) begin
      if (ctl.cycle - t0 > max_cycles) begin
        for (int r = 0; r < int'(cfg.num_rings); r++) begin
          if (!done[r]) begin
            model_ring(r, m_cnt, m_state);
            rd(rreg(r, RR_DONE_COUNT), dc);
            rd(rreg(r, RR_STATE), st);
            vtm_tb_report::error($sformatf(
                                 {
                                   "ring %0d: after %0d cycles DONE_COUNT %0d STATE %0d, ",
                                   "model %0d and %0d"
                                 },
                                 r,
                                 max_cycles,
                                 dc,
                                 st,
                                 m_cnt,
                                 m_state
                                 ));
          end
        end
        return;
      end
      if (use_irq) begin
        irqmon.wait_any(poll_interval * 4);
        if (irqmon.any_high()) isr();
      end else begin
        repeat (poll_interval) @(ctl.cb);
      end
      for (int r = 0; r < int'(cfg.num_rings); r++) begin
        if (done[r]) continue;
        model_ring(r, m_cnt, m_state);
        rd(rreg(r, RR_DONE_COUNT), dc);
        sb.on_done_count(r, dc);
        if (dc == 32'(m_cnt)) begin
          rd(rreg(r, RR_STATE), st);
          if (st == 32'(m_state)) done[r] = 1'b1;
        end
      end
    end
  endtask

  // Ring registers against the model, interrupt status against the model's events, interrupt
  // outputs against IRQ_STATUS and IRQ_ENABLE; then clear the status.
  task checkpoint(bit [RINGS_LIMIT-1:0] mask = '1);
    bit [31:0] v[7];
    bit [31:0] st;
    bit [31:0] en;
    bit [31:0] rdone;
    bit [31:0] rerr;
    bit [RINGS_LIMIT-1:0] quiet;
    int m_cnt;
    int m_state;
    // A ring outside mask is quiet when it has completed what the model predicts; one that is
    // still running keeps its interrupt events for a later checkpoint (the model completes a
    // job at its doorbell, the block later).
    quiet = mask;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      if (mask[r]) continue;
      model_ring(r, m_cnt, m_state);
      rd(rreg(r, RR_DONE_COUNT), v[5]);
      rd(rreg(r, RR_STATE), v[1]);
      quiet[r] = (v[5] == 32'(m_cnt)) && (v[1] == 32'(m_state));
    end
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      if (!mask[r]) continue;
      rd(rreg(r, RR_CONS), v[0]);
      rd(rreg(r, RR_STATE), v[1]);
      rd(rreg(r, RR_ERR_CODE), v[2]);
      rd(rreg(r, RR_ERR_ADDR_LO), v[3]);
      rd(rreg(r, RR_ERR_ADDR_HI), v[4]);
      rd(rreg(r, RR_DONE_COUNT), v[5]);
      rd(rreg(r, RR_PROD), v[6]);
      sb.on_done_count(r, v[5]);
      sb.check_ring(r, v[0], v[1], v[2], v[3], v[4], v[5]);
      vtm_tb_report::check(v[6] == 32'(ring_prod[r]), $sformatf(
                           "ring %0d: PROD reads %0d, written %0d", r, v[6], ring_prod[r]));
    end
    rd(REG_IRQ_STATUS, st);
    rd(REG_IRQ_ENABLE, en);
    rd(REG_RING_DONE, rdone);
    rd(REG_RING_ERR, rerr);
    vtm_tb_report::check(en == 32'(sb.irq_enable), $sformatf(
                         "IRQ_ENABLE reads 0x%08h, written 0x%0h", en, sb.irq_enable));
    repeat (4) @(ctl.cb);
    vtm_tb_report::check(
        irqmon.done_q == (st[IRQ_JOB_DONE] & en[IRQ_JOB_DONE]), $sformatf(
        "irq_done_o %0d with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h", irqmon.done_q, st, en));
    vtm_tb_report::check(
        irqmon.err_q == (st[IRQ_JOB_ERR] & en[IRQ_JOB_ERR]), $sformatf(
        "irq_error_o %0d with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h", irqmon.err_q, st, en));
    // An interrupt event (its status bit set) with its enable, the output just checked
    // against both.
    if (st[IRQ_JOB_DONE]) cov.sample_irq(0, en[IRQ_JOB_DONE]);
    if (st[IRQ_JOB_ERR]) cov.sample_irq(1, en[IRQ_JOB_ERR]);
    sb.observe_irq_regs(st, rdone, rerr);
    sb.checkpoint_irq(quiet);
    if (st != 0) wr(REG_IRQ_STATUS, st);
    if (rdone != 0) wr(REG_RING_DONE, rdone);
    if (rerr != 0) wr(REG_RING_ERR, rerr);
    rd_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clear");
    rd_check(REG_RING_DONE, 32'h0, "RING_DONE after clear");
    rd_check(REG_RING_ERR, 32'h0, "RING_ERR after clear");
    repeat (4) @(ctl.cb);
    vtm_tb_report::check(!irqmon.done_q && !irqmon.err_q,
                         "interrupt output high after IRQ_STATUS was cleared");
  endtask
endclass
