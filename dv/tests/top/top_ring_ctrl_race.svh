// top_ring_ctrl_race: the drain, abort and step sequences of the register chapter against a ring
// that halts or stops between software's STATE read and its CTRL write (register chapter, CTRL
// and "Programming sequences"; descriptor chapter, ring state machine and status codes), on
// every configuration, ring 0, 40-cycle reads, no memory back-pressure, interrupts disabled
// (completion by polling). Three cases, each swept cycle by cycle:
// (a) drain against a halt: two one-vector jobs with status write-back, the first one's H read
//     answered SLVERR, B responses 60 cycles after the beat. Software reads STATE and, if it
//     reads RUNNING, writes CTRL = WEIGHT | DRAIN | ENABLE;
// (c) step against a halt: STEP_MODE 1, two jobs of four 4 x 1 QPSK vectors (K 1, G 1: a tile
//     per vector), each tile released by CTRL = WEIGHT | STEP_MODE | STEP | ENABLE; the second
//     tile's H read answered SLVERR. Software reads STATE and, if RUNNING, writes the next STEP;
// (b) abort against the end of a drain: four one-vector jobs, B responses held; DRAIN written
//     while the first two are active (STATE DRAINING), then the B responses released. Software
//     reads STATE and, if it reads DRAINING, writes CTRL = WEIGHT | ABORT | ENABLE.
// The read starts at a swept offset from a reference event: the failing H read's AR (a, c) or
// the release of the B responses (b). A first try without the write finds the end (the halt,
// or STOPPED) from the ring state (bound probe vtm_top_probe); the sweep covers every core
// cycle from 70 before it to 10 after it. The probe also gives, for each try, the ring state at
// the cycle the CTRL write reaches the core (its DRAIN, ABORT or STEP pulse). A try is in the
// window when software read RUNNING (DRAINING in b) and the write reached the core after the
// halt (the stop). Checked on every try:
// - a, c: STATE ends HALTED, whether the write came before the halt (no effect on the outcome)
//   or after it; no read of the ring's descriptors or of its jobs' inputs after the halt; the
//   job after CONS writes no status word; CONS, STATE, ERR_CODE (ST_RD_ERR), ERR_ADDR,
//   DONE_COUNT and IRQ_STATUS.JOB_ERR and RING_ERR against the model, the failing job's status
//   word and LLR area against it; then the error window is removed, the ring enabled again
//   (CTRL ENABLE = 1, STEP_MODE 0) and the job after CONS completes bit-exact against the model;
// - b: STATE ends STOPPED; no read of the ring's descriptors or of its jobs' inputs after the
//   stop; the two jobs that were not started write no status word and no LLR byte; CONS 2 and
//   DONE_COUNT up by 2. A write that came after the stop has no effect: ERR_CODE unchanged,
//   no IRQ_STATUS.JOB_ERR, no RING_ERR bit, both jobs ST_OK and bit-exact against the model. An
//   abort that came while DRAINING is carried out: ERR_CODE ST_ABORTED, JOB_ERR and the ring's
//   RING_ERR bit; each of the two jobs completes ST_OK (LLRs bit-exact against the model) or
//   ST_ABORTED (LLR area undefined), in ring order (the model has no abort: those jobs'
//   expectations are taken out of it once checked).
// Each case prints its sweep, its hit count, the end's offsets and the tries that failed a check,
// and fails when no try landed in the window, or when the sweep does not reach from before the
// end (a write that came before it) to after it (a read of the final state). Fixed seed.
class top_ring_ctrl_race extends vtm_test_base;
  localparam int R = 0;  // the ring under test
  localparam int Before = 70;  // sweep from this many cycles before the calibrated end
  localparam int After = 10;  // to this many after it
  localparam int Settle = 1000;  // cycles after the end (and the write) before the checks
  localparam int Lead = 150;  // (b): cycles from the base to the release of the B responses

  // Monitor state of the current try (ring R)
  bit armed;
  vtm_addr_t trig_a;  // (a, c): the reference event is the first AR whose burst holds trig_a
  bit trig_on;
  longint unsigned t_trig;
  vtm_ring_state_e end_state;
  vtm_ring_state_e last_state;
  longint unsigned t_end;  // cycle at which the ring state became end_state
  bit cmd_seen;
  longint unsigned t_cmd;  // cycle of the first DRAIN, ABORT or STEP pulse at the core
  vtm_ring_state_e st_cmd;  // ring state in that cycle
  int unsigned n_after;  // reads of the ring's areas from t_end on
  int unsigned n_tiles;  // tile commands of ring R
  vtm_addr_t area_lo[$];
  vtm_addr_t area_hi[$];
  // Sweep figures of the current case
  int unsigned n_try;
  int unsigned n_hit;
  int unsigned n_before;
  int unsigned n_end_read;
  int unsigned n_skip;
  int unsigned n_fail;  // tries that failed a check
  int unsigned n_fail_hit;  // of them, tries in the window
  int unsigned n_aborted;  // (b): jobs that completed ST_ABORTED
  longint d_min;
  longint d_max;
  bit [31:0] err_exp;  // (b): ERR_CODE that the ring must hold

  function new(vtm_env env_i);
    super.new("top_ring_ctrl_race", env_i);
    min_jobs = 300;
  endfunction

  virtual function void configure();
    cfg.no_backpressure();
    cfg.rd_latency = 40;
    cfg.wr_latency = 40;
    cfg.watchdog_cycles = 8_000_000;
  endfunction

  function bit [31:0] ctrl(bit [7:0] b0);
    return {20'b0, 4'(env.regs.ring_weight[R]), b0};
  endfunction

  function void add_area(vtm_addr_t base, int unsigned n);
    area_lo.push_back(base);
    area_hi.push_back(base + vtm_addr_t'(n));
  endfunction

  function void add_job_areas(vtm_job j);
    add_area(j.h_base, j.h_span());
    add_area(j.y_base, j.y_span());
  endfunction

  function void arm(vtm_ring_state_e es, bit use_trig, vtm_addr_t ta);
    end_state = es;
    trig_on = use_trig;
    trig_a = ta;
    t_trig = 0;
    t_end = 0;
    cmd_seen = 1'b0;
    t_cmd = 0;
    n_after = 0;
    n_tiles = 0;
    last_state = probe.ring_state[R];
    armed = 1'b1;
  endfunction

  task monitor();
    vtm_addr_t a;
    vtm_addr_t lo;
    vtm_addr_t hi;
    vtm_addr_t bb;
    vtm_ring_state_e s;
    vtm_regs_pkg::vtm_ring_cmd_t c;
    bit [QR_LIMIT-1:0] hs;
    bb = vtm_addr_t'(cfg.beat_bytes());
    forever begin
      @(negedge env.ctl.clk_i);
      if (!armed) continue;
      s = probe.ring_state[R];
      c = probe.ring_cmd[R];
      if (t_end == 0 && s == end_state && last_state != end_state) t_end = env.ctl.cycle;
      last_state = s;
      if (!cmd_seen && (c.drain_req || c.abort_req || c.step_req)) begin
        cmd_seen = 1'b1;
        t_cmd = env.ctl.cycle;
        st_cmd = s;
      end
      hs = probe.jm_tb_cmd_valid & probe.jm_tb_cmd_ready;
      if (hs != '0 && probe.jm_tb_cmd.hdr.ring == RING_W'(R)) n_tiles++;
      if (!(env.axi_vif.arvalid && env.axi_vif.arready)) continue;
      a  = env.axi_vif.araddr;
      lo = a & ~(bb - 1);
      hi = lo + vtm_addr_t'(env.axi_vif.arlen + 1) * bb;
      if (trig_on && t_trig == 0 && trig_a >= lo && trig_a < hi) t_trig = env.ctl.cycle;
      if (t_end == 0) continue;
      foreach (area_lo[i]) begin
        if (lo < area_hi[i] && area_lo[i] < hi) begin
          n_after++;
          break;
        end
      end
    end
  endtask

  function vtm_job mkjob(bit step_job);
    vtm_job j;
    j = env.seq.new_job();
    // A step job's H (NR 4 x NT 1, 16 bytes) fills a whole number of bus beats: the error window
    // on the second vector's H fails the second tile's read only.
    j.want_nt = step_job ? 1 : 2;
    j.want_nr = step_job ? 4 : 2;
    j.want_modu = MOD_QPSK;
    j.want_k = step_job ? 1 : 2;
    j.want_g = 1;
    j.want_count = step_job ? 4 : 1;
    j.want_flags = 2;  // status write-back, no interrupt on done
    j.want_compact = 1;
    env.seq.rand_job(j);
    env.seq.place(j);
    return j;
  endfunction

  task wait_until(longint unsigned t);
    while (env.ctl.cycle < t) @(env.ctl.cb);
  endtask

  task read_state(output bit [31:0] st);
    env.regs.rd(env.regs.rreg(R, RR_STATE), st);
    env.cov.sample_state(R, st);
  endtask

  // Classify a try by the ring state at the cycle its write reached the core.
  function string classify(string c, bit wrote, bit calib, vtm_ring_state_e mid);
    if (calib) return "calibration";
    if (!wrote) begin
      n_end_read++;
      return "read the end state, no write";
    end
    vtm_tb_report::check(cmd_seen, $sformatf(
                         "race %s: the CTRL write never reached the core (test error)", c));
    if (cmd_seen && st_cmd == end_state) begin
      n_hit++;
      return "IN THE WINDOW (write after the end)";
    end
    vtm_tb_report::check(cmd_seen && (st_cmd == mid || st_cmd == RING_RUNNING), $sformatf(
                         "race %s: ring state %0d when the write reached the core", c, st_cmd));
    n_before++;
    return "write before the end";
  endfunction

  function void note_end(longint d);
    if (d < d_min) d_min = d;
    if (d > d_max) d_max = d;
  endfunction

  // One try of case (a) (step 0) or (c) (step 1); calib: no write. d_end: the halt's offset
  // from the failing H read's AR.
  task halt_try(bit step, bit calib, int off, output longint d_end);
    vtm_job ja;
    vtm_job jb;
    vtm_job q[$];
    bit [31:0] st;
    bit [31:0] v;
    bit wrote;
    vtm_addr_t ea;
    vtm_addr_t sa_b;
    longint unsigned t0;
    string c;
    string how;
    c = step ? "step" : "drain";
    new_ring(R, 8);
    if (step) env.regs.wr(env.regs.rreg(R, RR_CTRL), ctrl(8'h09));
    ja = mkjob(step);
    jb = mkjob(step);
    // The H of the job's first vector (a) or second vector (c, its second tile).
    ea = step ? ja.h_base + vtm_addr_t'(ja.h_stride) : ja.h_base;
    env.sb.add_window(ea, 4, 1'b0, AXI_RESP_SLVERR);
    env.cov.sample_err(3, AXI_RESP_SLVERR);
    area_lo.delete();
    area_hi.delete();
    add_area(env.regs.ring_base[R], 64 * env.regs.ring_size[R]);
    add_job_areas(ja);
    add_job_areas(jb);
    sa_b = env.regs.desc_addr(R, 1) + 4 * DW_STATUS;
    arm(RING_HALTED, 1'b1, ea);
    q.push_back(ja);
    q.push_back(jb);
    env.seq.submit(R, q);
    if (step) begin
      env.regs.wr(env.regs.rreg(R, RR_CTRL), ctrl(8'h19));
      env.wait_cycles(600);
      env.regs.wr(env.regs.rreg(R, RR_CTRL), ctrl(8'h19));
    end
    t0 = env.ctl.cycle;
    while (t_trig == 0 && env.ctl.cycle - t0 < 20_000) @(env.ctl.cb);
    vtm_tb_report::check(t_trig != 0, $sformatf(
                         "race %s: the failing H read was not seen (test error)", c));
    wrote = 1'b0;
    st = '1;
    cmd_seen = 1'b0;  // the STEP writes above are no try's write
    if (!calib) begin
      if (env.ctl.cycle > t_trig + longint'(off)) begin
        n_skip++;
      end else begin
        wait_until(t_trig + longint'(off));
        read_state(st);
        if (st == RING_RUNNING) begin
          env.regs.wr(env.regs.rreg(R, RR_CTRL), ctrl(step ? 8'h19 : 8'h03));
          wrote = 1'b1;
        end
      end
    end
    t0 = env.ctl.cycle;
    while (t_end == 0 && env.ctl.cycle - t0 < 20_000) @(env.ctl.cb);
    env.wait_cycles(Settle);
    vtm_tb_report::check(t_end != 0, $sformatf("race %s: the ring never reached HALTED", c));
    d_end = longint'(t_end) - longint'(t_trig);
    if (!calib) n_try++;
    how = classify(c, wrote, calib, RING_RUNNING);
    note_end(d_end);
    vtm_tb_report::info($sformatf(
                        {
                          "race %s offset %0d: STATE read %0d, write at +%0d in state %0d, ",
                          "halt at +%0d: %s"
                        },
                        c,
                        off,
                        st,
                        cmd_seen ? longint'(t_cmd) - longint'(t_trig) : -1,
                        cmd_seen ? st_cmd : 0,
                        d_end,
                        how
                        ));
    read_state(v);
    vtm_tb_report::check(v == RING_HALTED, $sformatf(
                         "race %s offset %0d (%s): STATE %0d %0d cycles later, expected HALTED",
                         c,
                         off,
                         how,
                         v,
                         Settle
                         ));
    vtm_tb_report::check(n_after == 0, $sformatf(
                         {
                           "race %s offset %0d (%s): %0d reads of the ring's descriptors or ",
                           "its jobs' inputs after the halt"
                         },
                         c,
                         off,
                         how,
                         n_after
                         ));
    vtm_tb_report::check(
        !env.mem.was_written(sa_b), $sformatf(
        "race %s offset %0d (%s): the job after CONS wrote its status word", c, off, how));
    armed = 1'b0;
    // Ring registers, interrupt status and the failing job against the model.
    finish_rings(RINGS_LIMIT'(1 << R), 1'b0, 5_000);
    // The error removed, the ring enabled again: the job after CONS completes.
    env.sb.clear_windows();
    env.regs.ring_enable(R);
    finish_rings(RINGS_LIMIT'(1 << R), 1'b0, 50_000);
  endtask

  // One try of case (b); calib: no write. d_end: the stop's offset from the release of the B
  // responses.
  task abort_try(bit calib, int off, output longint d_end);
    vtm_job j[4];
    bit [31:0] w[16];
    bit [31:0] st;
    bit [31:0] v;
    bit [31:0] cons;
    bit [31:0] dc;
    bit [31:0] irq;
    bit [31:0] rerr;
    bit [31:0] sw;
    bit wrote;
    bit effective;
    bit aborted_seen;
    bit ok_sw;
    longint unsigned t0;
    longint unsigned t_base;
    int mj;
    int m_cons;
    int m_prod;
    int m_state;
    int m_code;
    longint m_addr;
    int m_src;
    int m_job;
    int m_dc;
    int unsigned n_bad;
    longint a;
    int value;
    int flag;
    vtm_addr_t sa;
    string how;
    new_ring(R, 8);
    vtm_sys_ring_get(R, m_cons, m_prod, m_state, m_code, m_addr, m_src, m_job, m_dc);
    for (int i = 0; i < 4; i++) j[i] = mkjob(1'b0);
    area_lo.delete();
    area_hi.delete();
    add_area(env.regs.ring_base[R], 64 * env.regs.ring_size[R]);
    for (int i = 0; i < 4; i++) add_job_areas(j[i]);
    // Jobs 0 and 1 go to the model; jobs 2 and 3, which the drain leaves in the ring, are
    // written to memory only (the model's PROD stays at 2).
    env.regs.write_desc(R, 0, j[0]);
    env.regs.write_desc(R, 1, j[1]);
    for (int i = 2; i < 4; i++) begin
      j[i].desc_words(w);
      for (int k = 0; k < 16; k++)
      env.mem.write32(env.regs.desc_addr(R, i) + vtm_addr_t'(4 * k), w[k]);
    end
    mj = int'(vtm_sys_job_num());
    cfg.bvalid_pct = 0;
    arm(RING_STOPPED, 1'b0, '0);
    env.regs.ring_prod[R] = 4;
    env.regs.wr(env.regs.rreg(R, RR_PROD), 32'd4);
    env.sb.on_prod(R, 2);
    t0 = env.ctl.cycle;
    while (n_tiles < 2 && env.ctl.cycle - t0 < 20_000) @(env.ctl.cb);
    vtm_tb_report::check(n_tiles >= 2, "race abort: two jobs did not start (test error)");
    env.regs.wr(env.regs.rreg(R, RR_CTRL), ctrl(8'h03));
    env.sb.on_drain(R);
    read_state(st);
    vtm_tb_report::check(st == RING_DRAINING, $sformatf(
                         "race abort: STATE %0d after DRAIN with the B responses held", st));
    env.wait_cycles(300);
    cmd_seen = 1'b0;
    t_base = env.ctl.cycle + Lead;
    wrote = 1'b0;
    st = '1;
    fork
      begin
        wait_until(t_base);
        cfg.bvalid_pct = 100;
      end
      begin
        if (!calib) begin
          wait_until(longint'(t_base) + longint'(off));
          read_state(st);
          if (st == RING_DRAINING) begin
            env.regs.wr(env.regs.rreg(R, RR_CTRL), ctrl(8'h05));
            wrote = 1'b1;
          end
        end
      end
    join
    t0 = env.ctl.cycle;
    while (t_end == 0 && env.ctl.cycle - t0 < 20_000) @(env.ctl.cb);
    env.wait_cycles(Settle);
    vtm_tb_report::check(t_end != 0, "race abort: the ring never reached STOPPED");
    d_end = longint'(t_end) - longint'(t_base);
    if (!calib) n_try++;
    how = classify("abort", wrote, calib, RING_DRAINING);
    note_end(d_end);
    effective = wrote && !(cmd_seen && st_cmd == RING_STOPPED);
    vtm_tb_report::info($sformatf(
                        {
                          "race abort offset %0d: STATE read %0d, write at +%0d in state %0d, ",
                          "stop at +%0d: %s"
                        },
                        off,
                        st,
                        cmd_seen ? longint'(t_cmd) - longint'(t_base) : -1,
                        cmd_seen ? st_cmd : 0,
                        d_end,
                        how
                        ));
    read_state(v);
    vtm_tb_report::check(v == RING_STOPPED, $sformatf(
                         "race abort offset %0d (%s): STATE %0d %0d cycles later, expected STOPPED",
                         off,
                         how,
                         v,
                         Settle
                         ));
    vtm_tb_report::check(n_after == 0, $sformatf(
                         {
                           "race abort offset %0d (%s): %0d reads of the ring's descriptors or ",
                           "its jobs' inputs after the stop"
                         },
                         off,
                         how,
                         n_after
                         ));
    for (int i = 2; i < 4; i++) begin
      n_bad = 0;
      for (int unsigned b = 0; b < j[i].llr_bytes(); b++)
      if (env.mem.was_written(j[i].llr_base + vtm_addr_t'(b))) n_bad++;
      sa = env.regs.desc_addr(R, i) + 4 * DW_STATUS;
      vtm_tb_report::check(!env.mem.was_written(sa) && n_bad == 0, $sformatf(
                           {
                             "race abort offset %0d (%s): job %0d, not started, wrote its ",
                             "status word (%0d) or %0d LLR bytes"
                           },
                           off,
                           how,
                           i,
                           env.mem.was_written(
                               sa
                           ),
                           n_bad
                           ));
    end
    armed = 1'b0;
    env.regs.rd(env.regs.rreg(R, RR_CONS), cons);
    env.regs.rd(env.regs.rreg(R, RR_DONE_COUNT), dc);
    env.regs.rd(env.regs.rreg(R, RR_ERR_CODE), v);
    env.regs.rd(REG_IRQ_STATUS, irq);
    env.regs.rd(REG_RING_ERR, rerr);
    vtm_tb_report::check(cons == 2 && dc == 32'(m_dc + 2), $sformatf(
                         "race abort offset %0d (%s): CONS %0d DONE_COUNT %0d, expected 2 and %0d",
                         off,
                         how,
                         cons,
                         dc,
                         m_dc + 2
                         ));
    if (effective) err_exp = 32'(ST_ABORTED);
    vtm_tb_report::check(
        v == err_exp, $sformatf(
        "race abort offset %0d (%s): ERR_CODE %0d, expected %0d", off, how, v, err_exp));
    vtm_tb_report::check(
        irq[IRQ_JOB_ERR] == effective && rerr == (effective ? 32'(1 << R) : 32'h0) &&
        !irq[IRQ_JOB_DONE],
        $sformatf(
        "race abort offset %0d (%s): IRQ_STATUS 0x%08h RING_ERR 0x%08h, expected %s",
        off,
        how,
        irq,
        rerr,
        effective ? "JOB_ERR and the ring's bit" : "neither"
        ));
    if (irq != 0) env.regs.wr(REG_IRQ_STATUS, irq);
    if (rerr != 0) env.regs.wr(REG_RING_ERR, rerr);
    vtm_sys_evt_clear();
    if (!effective) begin
      // Both jobs ST_OK, against the model.
      env.sb.on_done_count(R, dc);
      return;
    end
    // Aborted while DRAINING: each job ST_OK (as the model predicts) or ST_ABORTED, in ring
    // order; the ST_ABORTED ones leave the model.
    aborted_seen = 1'b0;
    for (int i = 0; i < 2; i++) begin
      sa = env.regs.desc_addr(R, i) + 4 * DW_STATUS;
      sw = env.mem.read32(sa);
      ok_sw = env.mem.was_written(sa) && sw[31:16] == j[i].tag[15:0] &&
          (sw[15:0] == 16'(ST_OK) || sw[15:0] == 16'(ST_ABORTED)) &&
          !(aborted_seen && sw[15:0] == 16'(ST_OK));
      vtm_tb_report::check(ok_sw, $sformatf(
                           {
                             "race abort offset %0d (%s): job %0d status word 0x%08h ",
                             "(written %0d), expected tag 0x%04h ",
                             "with ST_OK or ST_ABORTED in ring order"
                           },
                           off,
                           how,
                           i,
                           sw,
                           env.mem.was_written(
                               sa
                           ),
                           j[i].tag[15:0]
                           ));
      if (sw[15:0] == 16'(ST_OK)) begin
        n_bad = 0;
        for (int e = 0; e < vtm_sys_job_exp_num(mj + i); e++) begin
          vtm_sys_job_exp_get(mj + i, e, a, value, flag);
          if (flag == SYS_EXP_VALUE && (!env.mem.was_written(
                  vtm_addr_t'(a)
              ) || env.mem.bytes[vtm_addr_t'(a)] != 8'(value)))
            n_bad++;
        end
        vtm_tb_report::check(
            n_bad == 0, $sformatf(
            "race abort offset %0d: job %0d ST_OK with %0d bytes unlike the model", off, i, n_bad));
        env.sb.n_jobs_checked++;
        env.sb.n_vec_checked += j[i].count;
      end else begin
        aborted_seen = 1'b1;
        n_aborted++;
        for (int e = 0; e < vtm_sys_job_exp_num(mj + i); e++) begin
          vtm_sys_job_exp_get(mj + i, e, a, value, flag);
          void'(vtm_sys_exp_take(a, value, flag));
          env.mem.written.delete(vtm_addr_t'(a));
        end
        for (int b = 0; b < 4; b++) env.mem.written.delete(sa + vtm_addr_t'(b));
        for (int unsigned b = 0; b < j[i].llr_bytes(); b++)
        env.mem.written.delete(j[i].llr_base + vtm_addr_t'(b));
        env.sb.n_jobs_checked++;
      end
    end
    env.sb.checked[R] = vtm_sys_ring_counted(R);
  endtask

  // Calibration try, then the sweep from Before cycles before the end to After cycles after it.
  // kind 0: (a) drain against a halt, 1: (c) step against a halt, 2: (b) abort against the end
  // of a drain.
  task sweep(int kind);
    longint d_cal;
    longint d;
    int lo;
    int hi;
    int unsigned e0;
    int unsigned h0;
    string c;
    string ref_ev;
    c = (kind == 0) ? "drain" : (kind == 1) ? "step" : "abort";
    ref_ev = (kind == 2) ? "the release of the B responses" : "the failing H read's AR";
    n_try = 0;
    n_hit = 0;
    n_before = 0;
    n_end_read = 0;
    n_skip = 0;
    n_fail = 0;
    n_fail_hit = 0;
    n_aborted = 0;
    d_min = 64'sh7fff_ffff_ffff_ffff;
    d_max = -64'sh7fff_ffff_ffff_ffff;
    cfg.wr_latency = (kind == 2) ? 40 : 60;
    if (kind == 2) abort_try(1'b1, 0, d_cal);
    else halt_try(kind == 1, 1'b1, 0, d_cal);
    lo = int'(d_cal) - Before;
    hi = int'(d_cal) + After;
    if (kind != 2 && lo < 0) lo = 0;
    if (kind == 2 && lo < -(Lead - 10)) lo = -(Lead - 10);
    for (int off = lo; off <= hi; off++) begin
      e0 = vtm_tb_report::errors;
      h0 = n_hit;
      if (kind == 2) abort_try(1'b0, off, d);
      else halt_try(kind == 1, 1'b0, off, d);
      if (vtm_tb_report::errors != e0) begin
        n_fail++;
        if (n_hit != h0) n_fail_hit++;
      end
    end
    cfg.wr_latency = 40;
    vtm_tb_report::info($sformatf(
                        {
                          "race %s on the %s: offsets %0d to %0d from %s, end at +%0d ",
                          "(calibration; +%0d to +%0d over the sweep): %0d tries, %0d in the ",
                          "window, %0d wrote before the end, %0d read the end state, %0d skipped; ",
                          "%0d tries failed a check, %0d of them in the window%s"
                        },
                        c,
                        cfg.name(),
                        lo,
                        hi,
                        ref_ev,
                        d_cal,
                        d_min,
                        d_max,
                        n_try,
                        n_hit,
                        n_before,
                        n_end_read,
                        n_skip,
                        n_fail,
                        n_fail_hit,
                        (kind == 2) ? $sformatf(
                            "; %0d jobs ST_ABORTED", n_aborted
                        ) : ""
                        ));
    vtm_tb_report::check(
        n_hit > 0, $sformatf(
        "race %s: no try landed in the window (a sweep that misses it tests nothing)", c));
    vtm_tb_report::check(n_before > 0 && n_end_read > 0, $sformatf(
                         {
                           "race %s: the sweep does not span the end (%0d writes before it, ",
                           "%0d reads of the end state)"
                         },
                         c,
                         n_before,
                         n_end_read
                         ));
  endtask

  // ERR_CODE of ring R as the model predicts it.
  function bit [31:0] model_err_code();
    int m_cons;
    int m_prod;
    int m_state;
    int m_code;
    longint m_addr;
    int m_src;
    int m_job;
    int m_dc;
    vtm_sys_ring_get(R, m_cons, m_prod, m_state, m_code, m_addr, m_src, m_job, m_dc);
    return 32'(m_code);
  endfunction

  virtual task body();
    armed = 1'b0;
    env.regs.poll_interval = 50;
    env.regs.set_irq_enable(4'b0000);
    fork
      monitor();
    join_none
    sweep(0);
    sweep(1);
    err_exp = model_err_code();
    sweep(2);
  endtask
endclass
