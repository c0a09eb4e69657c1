// vtm_scoreboard: compares what the block leaves in memory and in its registers with the
// transaction model (dv/model/vtm_model_sys, DPI-C).
// - Every input the testbench writes goes to the AXI memory and to the model; every register
//   event that matters (ring set-up, enable, doorbell, CTRL.LLR_INV, reset) goes to the model.
// - When software sees DONE_COUNT pass a job, the job's LLR bytes and status word must already
//   be in memory (writes are committed at their B response), equal to the model's.
// - At a checkpoint (rings quiet) CONS, STATE, ERR_CODE, ERR_ADDR and DONE_COUNT of each ring
//   equal the model's; the interrupt status bits seen since the last checkpoint equal the
//   model's events. ERR_ADDR of a read or write error must be the address of a failing burst of
//   that job as seen on the bus.
// - At the end every byte the block wrote must be one the model expects (or a don't-care byte
//   of a failed or interrupted job), and every byte the model expects must have been written.
// - After the status write of a job with "interrupt on done" is answered, irq_done_o must be
//   high within irq_lat_max cycles (while IRQ_ENABLE.JOB_DONE is set).
class vtm_scoreboard;
  vtm_tb_cfg cfg;
  vtm_axi_mem mem;
  vtm_axi_monitor axmon;
  vtm_irq_monitor irqmon;
  vtm_coverage cov;
  virtual vtm_ctl_if ctl;

  int unsigned checked[RINGS_LIMIT];
  int unsigned jobs_seen;
  int stat_job[vtm_addr_t];  // status word address -> model job (OK, irq on done, write-back)
  vtm_job tb_job[vtm_addr_t];  // job item last written at a descriptor address
  bit [31:0] obs_irq;
  bit [31:0] obs_ring_done;
  bit [31:0] obs_ring_err;
  bit [31:0] obs_irq_all;  // IRQ_STATUS bits seen since the start (never cleared)
  // Interrupt events of a ring that was still running at a checkpoint: the model's events (its
  // completions are untimed: a job completes in the model at its doorbell) and the bits seen
  // are kept for the first checkpoint at which the ring is quiet; the IRQ_STATUS bit that such
  // a ring may raise is checked then too, against every event since its last check.
  int carry_done[RINGS_LIMIT];
  int carry_err[RINGS_LIMIT];
  bit carried[RINGS_LIMIT];  // the ring's events wait for a checkpoint at which it is quiet
  bit acc_done_yes;
  bit acc_done_either;
  bit acc_err;
  bit [3:2] dbg_irq_allow;  // CNT_OVF, TRACE_FULL: a test that makes them happen sets these
  bit llr_inv;
  bit [3:0] irq_enable;
  int unsigned epoch;  // resets so far

  int unsigned n_jobs_checked;
  int unsigned n_vec_checked;
  longint unsigned n_bytes_checked;
  int unsigned n_irq_lat_checked;
  int unsigned n_ring_checks;
  int unsigned n_err_addr_later;
  longint unsigned ber_bits;
  longint unsigned ber_errs;
  longint unsigned ber_zero;  // LLRs of 0: no decision

  function new(vtm_tb_cfg cfg_i, vtm_axi_mem mem_i, vtm_axi_monitor axmon_i,
               vtm_irq_monitor irqmon_i, vtm_coverage cov_i, virtual vtm_ctl_if ctl_i);
    cfg = cfg_i;
    mem = mem_i;
    axmon = axmon_i;
    irqmon = irqmon_i;
    cov = cov_i;
    ctl = ctl_i;
    vtm_sys_init(cfg.axi_dw, cfg.k_max, cfg.mod_max, cfg.num_rings);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------------------------
  // A testbench write over bytes the block wrote earlier (a ring entry reused for a new
  // descriptor): those bytes must have been expected, and their expectation ends here.
  function void mem_write32(vtm_addr_t a, bit [31:0] v);
    int ev;
    int ef;
    bit has;
    for (int b = 0; b < 4; b++) begin
      has = vtm_sys_exp_take(longint'(a + b), ev, ef) != 0;
      if (mem.was_written(a + b)) begin
        vtm_tb_report::check(has && (ef == SYS_EXP_DC || 8'(ev) == mem.bytes[a+b]), $sformatf(
                             "memory: the block wrote 0x%02h at 0x%010h, %s",
                             mem.bytes[a+b],
                             a + b,
                             has ? $sformatf(
                                 "model 0x%02h", ev
                             ) : "which no job may write"
                             ));
        mem.written.delete(a + b);
      end
    end
    mem.write32(a, v);
    vtm_sys_mem_write32(longint'(a), int'(v));
  endfunction

  function void add_window(vtm_addr_t base, longint unsigned size, bit dir, bit [1:0] resp);
    void'(mem.add_window(base, size, dir, resp));
    void'(vtm_sys_err_add(longint'(base), longint'(size), int'(dir), int'(resp)));
  endfunction

  function void clear_windows();
    mem.clear_windows();
    vtm_sys_err_clear();
  endfunction

  function void note_job(vtm_addr_t desc_addr, vtm_job j);
    tb_job[desc_addr] = j;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register events
  // ---------------------------------------------------------------------------------------------
  function void on_ring_setup(int r, vtm_addr_t base, int unsigned size);
    if (vtm_sys_ring_setup(r, longint'(base), int'(size)) != 0)
      vtm_tb_report::error($sformatf("model refused the set-up of ring %0d (size %0d)", r, size));
  endfunction

  function void on_enable(int r);
    vtm_sys_ring_enable(r, int'(llr_inv));
    register_new_jobs();
  endfunction

  function void on_drain(int r);
    vtm_tb_report::check(
        vtm_sys_ring_drain(r) == 0, $sformatf(
        "ring %0d drained with descriptors left: outcome not predicted (test error)", r));
  endfunction

  function void on_prod(int r, int unsigned prod);
    vtm_sys_ring_prod(r, int'(prod), int'(llr_inv));
    register_new_jobs();
  endfunction

  function void on_reset();
    epoch++;
    vtm_sys_reset();
    foreach (checked[i]) checked[i] = 0;
    stat_job.delete();
    obs_irq = '0;
    obs_ring_done = '0;
    obs_ring_err = '0;
    foreach (carry_done[r]) begin
      carry_done[r] = SYS_EVT_NO;
      carry_err[r]  = SYS_EVT_NO;
      carried[r]    = 1'b0;
    end
    acc_done_yes = 1'b0;
    acc_done_either = 1'b0;
    acc_err = 1'b0;
    llr_inv = 1'b0;
    irq_enable = '0;
    axmon.set_attr(32'h0000_0303);
  endfunction

  function void register_new_jobs();
    int ring;
    int index;
    longint desc;
    int status;
    int counted;
    int nt;
    int nr;
    int modu;
    int k;
    int g;
    int count;
    bit [31:0] flags;
    for (int j = int'(jobs_seen); j < vtm_sys_job_num(); j++) begin
      vtm_sys_job_get(j, ring, index, desc, status, counted, nt, nr, modu, k, g, count);
      vtm_tb_report::debug($sformatf(
                           "model job %0d: ring %0d index %0d status %0d", j, ring, index, status));
      cov.sample_status(status);
      flags = mem.read32(vtm_addr_t'(desc) + 4 * DW_FLAGS);
      // A ring entry is reused: the entry's latest job decides whether its status write must
      // raise the done interrupt.
      if (status == ST_OK && flags[0] && flags[1]) stat_job[vtm_addr_t'(desc)+4*DW_STATUS] = j;
      else stat_job.delete(vtm_addr_t'(desc) + 4 * DW_STATUS);
    end
    jobs_seen = vtm_sys_job_num();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------------------------
  // Software read DONE_COUNT of ring r (value since reset): check every job newly passed.
  function void on_done_count(int r, bit [31:0] dc);
    int unsigned n;
    int job;
    n = vtm_sys_ring_counted(r);
    vtm_tb_report::check(dc <= n, $sformatf(
                         "ring %0d: DONE_COUNT %0d, the model completes only %0d jobs", r, dc, n));
    vtm_tb_report::check(dc >= checked[r], $sformatf(
                         "ring %0d: DONE_COUNT went back from %0d to %0d", r, checked[r], dc));
    while (checked[r] < dc && checked[r] < n) begin
      job = vtm_sys_ring_counted_job(r, checked[r]);
      check_job(job);
      vtm_sys_job_confirm(job);
      checked[r]++;
    end
  endfunction

  function void check_job(int job);
    int ring;
    int index;
    longint desc;
    int status;
    int counted;
    int nt;
    int nr;
    int modu;
    int k;
    int g;
    int count;
    longint a;
    int value;
    int flag;
    int unsigned nbad;
    int unsigned nvb;
    longint llr_base;
    int llr_n;
    string first;
    vtm_sys_job_get(job, ring, index, desc, status, counted, nt, nr, modu, k, g, count);
    vtm_sys_job_llr_area(job, llr_base, llr_n);
    nbad  = 0;
    first = "";
    nvb   = nt * 2 * (modu + 1);
    for (int i = 0; i < vtm_sys_job_exp_num(job); i++) begin
      vtm_sys_job_exp_get(job, i, a, value, flag);
      if (flag != SYS_EXP_VALUE) continue;
      n_bytes_checked++;
      if (!mem.was_written(vtm_addr_t'(a)) || mem.bytes[vtm_addr_t'(a)] != 8'(value)) begin
        nbad++;
        if (first == "") begin
          if (a >= llr_base && a < llr_base + llr_n)
            first = $sformatf(
                "vector %0d byte %0d at 0x%010h: %s, model 0x%02h",
                (a - llr_base) / nvb,
                (a - llr_base) % nvb,
                a,
                mem.was_written(
                    vtm_addr_t'(a)
                ) ? $sformatf(
                    "memory 0x%02h", mem.bytes[vtm_addr_t'(a)]
                ) : "not written",
                value
            );
          else
            first = $sformatf(
                "status word byte at 0x%010h: %s, model 0x%02h",
                a,
                mem.was_written(
                    vtm_addr_t'(a)
                ) ? $sformatf(
                    "memory 0x%02h", mem.bytes[vtm_addr_t'(a)]
                ) : "not written",
                value
            );
        end
      end
    end
    vtm_tb_report::check(nbad == 0, $sformatf(
                         {
                           "ring %0d job at index %0d (%0dx%0d mod %0d K=%0d V=%0d, status %0d): ",
                           "%0d bytes differ; first: %s"
                         },
                         ring,
                         index,
                         nr,
                         nt,
                         modu,
                         k,
                         count,
                         status,
                         nbad,
                         first
                         ));
    n_jobs_checked++;
    if (status == ST_OK) n_vec_checked += count;
    if (status == ST_OK) ber_job(vtm_addr_t'(desc), llr_base);
    vtm_tb_report::debug(
        $sformatf("checked job %0d ring %0d index %0d status %0d", job, ring, index, status));
  endfunction

  // Hard decisions of the non-zero LLRs in memory against the transmitted bits.
  function void ber_job(vtm_addr_t desc, longint llr_base);
    vtm_job j;
    bit [7:0] b;
    bit hard;
    bit tx;
    if (!tb_job.exists(desc)) return;
    j = tb_job[desc];
    if (!j.ber_valid || vtm_addr_t'(llr_base) != j.llr_base) return;
    for (int unsigned v = 0; v < j.count; v++)
    for (int unsigned l = 0; l < j.nt; l++)
    for (int unsigned q = 0; q < j.m(); q++) begin
      b = mem.bytes[j.llr_base+(v*j.nt+l)*j.m()+q];
      if (b == 0) begin
        ber_zero++;
        continue;
      end
      hard = llr_inv ? !b[7] : b[7];
      tx   = j.x_bits[v*j.nt+l][q];
      ber_bits++;
      if (hard != tx) ber_errs++;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Ring registers
  // ---------------------------------------------------------------------------------------------
  function void check_ring(int r, bit [31:0] cons, bit [31:0] state, bit [31:0] code,
                           bit [31:0] addr_lo, bit [31:0] addr_hi, bit [31:0] dc);
    int m_cons;
    int m_prod;
    int m_state;
    int m_code;
    longint m_addr;
    int m_src;
    int m_job;
    int m_dc;
    vtm_addr_t a;
    vtm_addr_t cand[$];
    vtm_addr_t first;
    bit found;
    vtm_sys_ring_get(r, m_cons, m_prod, m_state, m_code, m_addr, m_src, m_job, m_dc);
    a = {addr_hi[7:0], addr_lo};
    n_ring_checks++;
    cov.sample_state(r, state);
    vtm_tb_report::check(cons == 32'(m_cons), $sformatf(
                         "ring %0d: CONS %0d, model %0d", r, cons, m_cons));
    vtm_tb_report::check(state == 32'(m_state), $sformatf(
                         "ring %0d: STATE %0d, model %0d", r, state, m_state));
    vtm_tb_report::check(code == 32'(m_code), $sformatf(
                         "ring %0d: ERR_CODE %0d, model %0d", r, code, m_code));
    vtm_tb_report::check(dc == 32'(m_dc), $sformatf(
                         "ring %0d: DONE_COUNT %0d, model %0d", r, dc, m_dc));
    vtm_tb_report::check(addr_hi[31:8] == 0, $sformatf(
                         "ring %0d: ERR_ADDR_HI reserved bits 0x%08h", r, addr_hi));
    if (m_code == 0) begin
      vtm_tb_report::check(a == 0, $sformatf(
                           "ring %0d: ERR_ADDR 0x%010h without a halt, expected 0", r, a));
      return;
    end
    if (m_src == SYS_ERRADDR_EXACT) begin
      vtm_tb_report::check(a == vtm_addr_t'(m_addr), $sformatf(
                           "ring %0d: ERR_ADDR 0x%010h, model 0x%010h", r, a, m_addr));
      return;
    end
    failing_bursts(m_job, m_src == SYS_ERRADDR_WR_BURST, cand, first);
    found = 1'b0;
    foreach (cand[i]) if (cand[i] == a) found = 1'b1;
    vtm_tb_report::check(cand.size() > 0, $sformatf(
                         "ring %0d: ERR_CODE %0d but no failing %s burst of the job was seen",
                         r,
                         m_code,
                         m_src == SYS_ERRADDR_WR_BURST ? "write" : "read"
                         ));
    vtm_tb_report::check(
        found || cand.size() == 0, $sformatf(
        "ring %0d: ERR_ADDR 0x%010h is no failing burst of the job (first 0x%010h)", r, a, first));
    if (found && a != first) begin
      n_err_addr_later++;
      vtm_tb_report::info(
          $sformatf(
          "ring %0d: ERR_ADDR 0x%010h names a failing burst issued after 0x%010h", r, a, first));
    end
  endfunction

  // Failing bursts on the bus that belong to model job 'job': reads that overlap one of its
  // input fetches, or writes that overlap its LLR area. first: the earliest issued.
  function void failing_bursts(int job, bit wr, ref vtm_addr_t cand[$], ref vtm_addr_t first);
    vtm_addr_t lo;
    vtm_addr_t hi;
    longint ia;
    int inb;
    longint base;
    int n;
    longint unsigned best;
    vtm_addr_t bb;
    bb = vtm_addr_t'(cfg.beat_bytes());
    cand.delete();
    first = '0;
    best  = '1;
    if (wr) begin
      vtm_sys_job_llr_area(job, base, n);
      foreach (axmon.wr_err[i]) begin
        lo = axmon.wr_err[i].addr & ~(bb - 1);
        hi = lo + vtm_addr_t'(axmon.wr_err[i].len + 1) * bb;
        if (lo < vtm_addr_t'(base + n) && vtm_addr_t'(base) < hi) begin
          cand.push_back(axmon.wr_err[i].addr);
          if (axmon.wr_err[i].seq < best) begin
            best  = axmon.wr_err[i].seq;
            first = axmon.wr_err[i].addr;
          end
        end
      end
      return;
    end
    foreach (axmon.rd_err[i]) begin
      lo = axmon.rd_err[i].addr & ~(bb - 1);
      hi = lo + vtm_addr_t'(axmon.rd_err[i].len + 1) * bb;
      for (int f = 0; f < vtm_sys_job_in_num(job); f++) begin
        vtm_sys_job_in_get(job, f, ia, inb);
        if (lo < vtm_addr_t'(ia + inb) && vtm_addr_t'(ia) < hi) begin
          cand.push_back(axmon.rd_err[i].addr);
          if (axmon.rd_err[i].seq < best) begin
            best  = axmon.rd_err[i].seq;
            first = axmon.rd_err[i].addr;
          end
          break;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Interrupt status
  // ---------------------------------------------------------------------------------------------
  function void observe_irq_regs(bit [31:0] irq_st, bit [31:0] rdone, bit [31:0] rerr);
    obs_irq |= irq_st;
    obs_irq_all |= irq_st;
    obs_ring_done |= rdone;
    obs_ring_err |= rerr;
  endfunction

  // Model events of one ring: the carried ones and the new ones together.
  static function int evt_join(int a, int b);
    if (a == SYS_EVT_YES || b == SYS_EVT_YES) return SYS_EVT_YES;
    if (a == SYS_EVT_EITHER || b == SYS_EVT_EITHER) return SYS_EVT_EITHER;
    return SYS_EVT_NO;
  endfunction

  // Events seen since the last checkpoint against the model's; then both start afresh. quiet:
  // the rings that have completed what the model predicts (the rings waited for, and every
  // other ring whose DONE_COUNT and STATE already equal the model's). A ring that is not quiet
  // may still raise the events the model has for it: its events and the bits seen of it are
  // carried to the next checkpoint, and so is the check of the IRQ_STATUS bit it may raise.
  function void checkpoint_irq(bit [RINGS_LIMIT-1:0] quiet = '1);
    int d;
    int e;
    bit defer_done;
    bit defer_err;
    defer_done = 1'b0;
    defer_err  = 1'b0;
    for (int r = 0; r < int'(cfg.num_rings); r++) begin
      vtm_sys_ring_evt(r, d, e);
      d = evt_join(carry_done[r], d);
      e = evt_join(carry_err[r], e);
      if (!quiet[r]) begin
        carry_done[r] = d;
        carry_err[r]  = e;
        if (d != SYS_EVT_NO || obs_ring_done[r]) defer_done = 1'b1;
        if (e != SYS_EVT_NO || obs_ring_err[r]) defer_err = 1'b1;
        if (d != SYS_EVT_NO || e != SYS_EVT_NO || obs_ring_done[r] || obs_ring_err[r])
          carried[r] = 1'b1;
        continue;
      end
      carry_done[r] = SYS_EVT_NO;
      carry_err[r]  = SYS_EVT_NO;
      carried[r]    = 1'b0;
      if (d == SYS_EVT_YES) acc_done_yes = 1'b1;
      if (d == SYS_EVT_EITHER) acc_done_either = 1'b1;
      if (e == SYS_EVT_YES) acc_err = 1'b1;
      if (d != SYS_EVT_EITHER)
        vtm_tb_report::check(
            obs_ring_done[r] == (d == SYS_EVT_YES), $sformatf(
            "ring %0d: RING_DONE bit seen %0d, model %0d", r, obs_ring_done[r], d == SYS_EVT_YES));
      vtm_tb_report::check(
          obs_ring_err[r] == (e == SYS_EVT_YES), $sformatf(
          "ring %0d: RING_ERR bit seen %0d, model %0d", r, obs_ring_err[r], e == SYS_EVT_YES));
      obs_ring_done[r] = 1'b0;
      obs_ring_err[r]  = 1'b0;
    end
    if (!defer_done) begin
      if (!acc_done_either || acc_done_yes)
        vtm_tb_report::check(
            obs_irq[IRQ_JOB_DONE] == acc_done_yes, $sformatf(
            "IRQ_STATUS.JOB_DONE seen %0d, model %0d", obs_irq[IRQ_JOB_DONE], acc_done_yes));
      acc_done_yes = 1'b0;
      acc_done_either = 1'b0;
      obs_irq[IRQ_JOB_DONE] = 1'b0;
    end
    if (!defer_err) begin
      vtm_tb_report::check(obs_irq[IRQ_JOB_ERR] == acc_err, $sformatf(
                           "IRQ_STATUS.JOB_ERR seen %0d, model %0d", obs_irq[IRQ_JOB_ERR], acc_err
                           ));
      acc_err = 1'b0;
      obs_irq[IRQ_JOB_ERR] = 1'b0;
    end
    vtm_tb_report::check(
        obs_irq[31:4] == 0 && (obs_irq[3:2] & ~dbg_irq_allow) == 0, $sformatf(
        "IRQ_STATUS bits 31:2 seen 0x%08h, the test allows 0x%0h", obs_irq, {dbg_irq_allow, 2'b00}
        ));
    vtm_tb_report::check(
        (obs_ring_done >> cfg.num_rings) == 0 && (obs_ring_err >> cfg.num_rings) == 0, $sformatf(
        "RING_DONE/RING_ERR bits at or above NUM_RINGS: 0x%08h 0x%08h", obs_ring_done, obs_ring_err
        ));
    vtm_sys_evt_clear();
    obs_irq[31:2] = '0;
    obs_ring_done &= 32'((1 << cfg.num_rings) - 1);
    obs_ring_err &= 32'((1 << cfg.num_rings) - 1);
  endfunction

  // irq_done_o after the answered status write of an "interrupt on done" job.
  task irq_latency_loop();
    vtm_axi_burst b;
    longint unsigned deadline;
    int unsigned ep;
    vtm_addr_t sa;
    int lo;
    forever begin
      axmon.wr_done_mb.get(b);
      ep = epoch;
      if (b.err || b.len != 0 || b.wstrb.size() != 1) continue;
      sa = b.addr & ~vtm_addr_t'(cfg.beat_bytes() - 1);
      for (int i = cfg.beat_bytes() - 1; i >= 0; i--) if (b.wstrb[0][i]) lo = i;
      sa += vtm_addr_t'(lo);
      if (!stat_job.exists(sa)) continue;
      if (!irq_enable[IRQ_JOB_DONE]) continue;
      deadline = b.t_done + cfg.irq_lat_max;
      while (ctl.cycle < deadline) @(ctl.cb);
      if (!irq_enable[IRQ_JOB_DONE] || ep != epoch) continue;
      n_irq_lat_checked++;
      vtm_tb_report::check(irqmon.seen_done_high && irqmon.last_done_high >= b.t_done, $sformatf(
                           {
                             "irq_done_o not high within %0d cycles of the status write at ",
                             "0x%010h (B at cycle %0d; last high at cycle %0d)"
                           },
                           cfg.irq_lat_max,
                           b.addr,
                           b.t_done,
                           irqmon.last_done_high
                           ));
      if (irqmon.seen_done_high && irqmon.last_done_high >= b.t_done) continue;
      fork
        irq_late_report(b.t_done);
      join_none
    end
  endtask

  // After a failed latency check: when irq_done_o did rise, for the report.
  task irq_late_report(longint unsigned t_done);
    longint unsigned t0;
    t0 = ctl.cycle;
    while (!irqmon.done_q && ctl.cycle - t0 < 100_000) @(ctl.cb);
    vtm_tb_report::info($sformatf(
                        "irq_done_o for the status write answered at cycle %0d: %s",
                        t_done,
                        irqmon.done_q ? $sformatf(
                            "high at cycle %0d", ctl.cycle
                        ) : "not high in 100000 cycles"
                        ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------
  function void final_check();
    int exp_flag[vtm_addr_t];
    longint a;
    int value;
    int flag;
    int unsigned n_missing;
    int unsigned n_wrong;
    int unsigned n_extra;
    vtm_addr_t first_extra;
    vtm_addr_t first_missing;
    // Interrupt events carried from a checkpoint at which the ring was still running and never
    // checked afterwards: the check could not run, so it fails.
    for (int r = 0; r < int'(cfg.num_rings); r++)
    vtm_tb_report::check(!carried[r], $sformatf(
                         {
                           "ring %0d: interrupt events (model %0d/%0d, seen %0d/%0d) not ",
                           "checked: the ring was still running at the last checkpoint"
                         },
                         r,
                         carry_done[r],
                         carry_err[r],
                         obs_ring_done[r],
                         obs_ring_err[r]
                         ));
    for (int r = 0; r < int'(cfg.num_rings); r++)
    vtm_tb_report::check(checked[r] == vtm_sys_ring_counted(r), $sformatf(
                         "ring %0d: the model completes %0d jobs, software saw %0d",
                         r,
                         vtm_sys_ring_counted(
                             r
                         ),
                         checked[r]
                         ));
    n_missing = 0;
    n_wrong   = 0;
    n_extra   = 0;
    for (int i = 0; i < vtm_sys_exp_num(); i++) begin
      vtm_sys_exp_get(i, a, value, flag);
      exp_flag[vtm_addr_t'(a)] = flag;
      if (flag != SYS_EXP_VALUE) continue;
      if (!mem.was_written(vtm_addr_t'(a))) begin
        if (n_missing == 0) first_missing = vtm_addr_t'(a);
        n_missing++;
      end else if (mem.bytes[vtm_addr_t'(a)] != 8'(value)) begin
        if (n_wrong == 0) first_missing = vtm_addr_t'(a);
        n_wrong++;
      end
    end
    foreach (mem.written[a2]) begin
      if (!exp_flag.exists(a2)) begin
        if (n_extra == 0) first_extra = a2;
        n_extra++;
      end
    end
    vtm_tb_report::check(n_missing == 0 && n_wrong == 0, $sformatf(
                         "memory: %0d expected bytes not written, %0d differ (first at 0x%010h)",
                         n_missing,
                         n_wrong,
                         first_missing
                         ));
    vtm_tb_report::check(
        n_extra == 0, $sformatf(
        "memory: %0d bytes written that no job may write (first at 0x%010h)", n_extra, first_extra
        ));
    vtm_tb_report::check(vtm_sys_model_errors() == 0, $sformatf(
                         "reference model refused %0d calls", vtm_sys_model_errors()));
  endfunction
endclass
