// top_dbg_trace_err: the trace events of failing jobs, descriptor errors and ring aborts (register
// chapter, "Trace": kinds ERROR and ABORT, with STATE), against the testbench's own log: the
// jobs it submitted (DESC, START, and DONE or ERROR with the status the system model gives the
// job), the TILE and QR_DONE events it saw at vtm_top's tile command and QR engine output
// handshakes (bound probe: ring, first vector index, engine), the ring state changes the
// descriptor chapter prescribes (RUNNING to HALTED after an error; RUNNING to ABORTING to
// STOPPED after an abort, with one ABORT event). Each scenario clears the trace (stop mode, the
// scenario's filter), runs on ring 0 (an abort also on ring 1) and reads the trace out:
// - every entry is an event of the log, taken once, passed by the filter; every logged event
//   the filter passes is recorded or counted in TRACE_DROPPED (exact: the trace is far from
//   full, so the register chapter leaves no other way to lose an event);
// - ERROR carries the ring, the job tag (undefined only for a descriptor whose read failed: its
//   content is not used) and the model's status; ABORT and STATE carry tag 0;
// - time order: the ERROR entry is not older than the job's START and TILE entries, the
//   HALTED or STOPPED state change not older than the ERROR entry, ABORT not younger than the
//   aborted job's ERROR entry and within 2 cycles of the change to ABORTING; and the event lies
//   between its cause seen by the testbench (the failing AXI response, the doorbell, the abort
//   write) and software seeing the result, with the timestamp's origin between the setup phase
//   and the response of the CLEAR write (PREADY comes after the write took effect);
// - the filter: a kind or ring bit at 0 keeps those events out (ERROR, ABORT and ring 1 each
//   excluded once while the rest is recorded).
// Scenarios: y read SLVERR and H read DECERR (ST_RD_ERR), LLR write SLVERR and DECERR
// (ST_WR_ERR), descriptor read SLVERR and DECERR (ST_DESC_ERR), two broken validation rules
// (ST_BAD_DESC), an abort of ring 0 and one of ring 1 while their jobs run. The transaction
// model has no abort: the aborted rings are checked here (STOPPED, ERR_CODE ST_ABORTED, status
// word, LLR bytes written equal to the model's) and their expectations leave the model, as in
// top_abort_lanes. Both configurations.
class top_dbg_trace_err extends top_dbg_base;
  bit [15:0] ring_tag[RINGS_LIMIT];  // tag of the job each ring runs (one job at a time)
  bit logging;  // the probe monitor logs TILE and QR_DONE events
  int unsigned n_tile[RINGS_LIMIT];  // tile commands seen per ring while logging
  longint unsigned t_rd_err;  // first read beat with an error response since the scenario began
  longint unsigned t_wr_err;  // first write response with an error since the scenario began
  longint unsigned t_clr_s;  // setup phase of the CLEAR write
  longint unsigned t_clr_e;  // its response
  int unsigned n_scn;

  function new(vtm_env env_i);
    super.new("top_dbg_trace_err", env_i);
    min_jobs = 8;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  // TILE and QR_DONE events at their handshakes; the first error responses on the bus.
  task monitor();
    bit [QR_LIMIT-1:0] cmd_hs;
    vtm_tile_hdr_t h;
    vtm_trc_exp_t e;
    forever begin
      @(negedge env.ctl.clk_i);
      if (!logging) continue;
      e.arg_any_low = 0;
      e.tag_any = 0;
      cmd_hs = probe.jm_tb_cmd_valid & probe.jm_tb_cmd_ready;
      if (cmd_hs != 0) begin
        h = probe.jm_tb_cmd.hdr;
        e.kind = TRC_KIND_TILE;
        e.ring = h.ring;
        e.tag = ring_tag[h.ring];
        e.arg = 20'(h.vec_first);
        exp_log.push_back(e);
        n_tile[h.ring]++;
      end
      for (int q = 0; q < int'(cfg.num_qr); q++) begin
        if (probe.qr_dist_valid[q] && probe.qr_dist_ready[q] && probe.qr_dist_last[q]) begin
          h = probe.qr_dist_hdr[q];
          e.kind = TRC_KIND_QR_DONE;
          e.ring = h.ring;
          e.tag = ring_tag[h.ring];
          e.arg = 20'(h.vec_first);
          exp_log.push_back(e);
        end
      end
      if (t_rd_err == 0 && env.axi_vif.rvalid && env.axi_vif.rready && env.axi_vif.rresp[1])
        t_rd_err = env.ctl.cycle;
      if (t_wr_err == 0 && env.axi_vif.bvalid && env.axi_vif.bready && env.axi_vif.bresp[1])
        t_wr_err = env.ctl.cycle;
    end
  endtask

  function void log_evt(int r, bit [3:0] kind, bit [15:0] tag, bit [19:0] arg, bit arg_any_low = 0,
                        bit tag_any = 0);
    vtm_trc_exp_t e;
    e.kind = kind;
    e.ring = 3'(r);
    e.tag = tag;
    e.arg = arg;
    e.arg_any_low = arg_any_low;
    e.tag_any = tag_any;
    exp_log.push_back(e);
  endfunction

  // DESC and START of a job that passes validation (its tiles come from the monitor).
  function void log_begin(int r, vtm_job j);
    ring_tag[r] = j.tag[15:0];
    log_evt(r, TRC_KIND_DESC, j.tag[15:0], 0);
    log_evt(r, TRC_KIND_START, j.tag[15:0], 20'(2 * r), 1);
  endfunction

  // Trace cleared and enabled in stop mode with the filter; the log and the error times reset.
  task trace_begin(bit [31:0] filter);
    env.regs.wr(REG_TRACE_FILTER, filter);
    exp_log.delete();
    t_rd_err = 0;
    t_wr_err = 0;
    foreach (n_tile[i]) n_tile[i] = 0;
    logging = 1;
    env.regs.wr(REG_TRACE_CTRL, 32'h5);
    t_clr_s = env.apb.last_setup_cycle;
    t_clr_e = env.ctl.cycle;
  endtask

  // Model job of the descriptor at ring r, entry idx, submitted last; its status.
  function int model_job(int r, int unsigned idx, output int status);
    int ring;
    int index;
    longint desc;
    int counted;
    int nt;
    int nr;
    int modu;
    int k;
    int g;
    int count;
    int st;
    status = -1;
    for (int m = vtm_sys_job_num() - 1; m >= 0; m--) begin
      vtm_sys_job_get(m, ring, index, desc, st, counted, nt, nr, modu, k, g, count);
      if (ring == r && index == int'(idx)) begin
        status = st;
        return m;
      end
    end
    vtm_tb_report::error($sformatf("ring %0d entry %0d: no model job (test error)", r, idx));
    return -1;
  endfunction

  // The single entry of kind and ring (whose argument matches when want_arg), if recorded.
  function bit find1(vtm_trc_entry_t ent[$], bit [3:0] kind, int r, output bit [31:0] ts,
                     input bit want_arg = 0, input bit [19:0] arg = 0);
    int n;
    n  = 0;
    ts = 0;
    foreach (ent[i]) begin
      if (ent[i].kind != kind || ent[i].ring != 3'(r) || (want_arg && ent[i].arg != arg)) continue;
      n++;
      ts = ent[i].ts;
    end
    return n == 1;
  endfunction

  // The event's time (timestamp plus the origin, which lies between the CLEAR write's setup and
  // response) lies within [lo, hi] of the testbench's cycles.
  function void check_window(bit [31:0] ts, longint unsigned lo, longint unsigned hi, string what);
    vtm_tb_report::check(t_clr_s + longint'(ts) <= hi && t_clr_e + longint'(ts) >= lo, $sformatf(
                         "%s: timestamp %0d puts the event at cycle %0d .. %0d, outside %0d .. %0d",
                         what,
                         ts,
                         t_clr_s + longint'(ts),
                         t_clr_e + longint'(ts),
                         lo,
                         hi
                         ));
  endfunction

  // Every entry of kind of ring r has a timestamp at most ts_max.
  function void check_before(vtm_trc_entry_t ent[$], bit [3:0] kind, int r, bit [31:0] ts_max,
                             string what);
    foreach (ent[i])
    if (ent[i].kind == kind && ent[i].ring == 3'(r))
      vtm_tb_report::check(ent[i].ts <= ts_max, $sformatf(
                           "%s: entry %0d (%s) younger than the job's end at %0d",
                           what,
                           i,
                           dbg.trc_str(
                               ent[i]
                           ),
                           ts_max
                           ));
  endfunction

  // Read-out and comparison with the log: every event recorded or dropped (exact).
  task readout(bit [31:0] filter, string what, output vtm_trc_entry_t ent[$]);
    bit [31:0] status;
    bit [31:0] count;
    bit [31:0] wptr;
    bit [31:0] dropped;
    int unsigned lost;
    logging = 0;
    dbg.trace_readout(ent, status, count, wptr, dropped, 32'h1);
    lost = trace_compare(ent, filter, what);
    vtm_tb_report::check(lost == dropped && count == ent.size() && status == 0, $sformatf(
                         {
                           "%s: %0d events logged, %0d entries, %0d not recorded, DROPPED %0d, ",
                           "STATUS 0x%0h"
                         },
                         what,
                         exp_log.size(),
                         count,
                         lost,
                         dropped,
                         status
                         ));
    vtm_tb_report::info(
        $sformatf("%s: %0d events, %0d recorded, %0d dropped", what, exp_log.size(), count, dropped
        ));
  endtask

  // The ERROR entry (when the filter passes it) and the state change to HALTED: ring, tag,
  // status through the log; time order and time window here.
  function void check_err_entries(vtm_trc_entry_t ent[$], bit [31:0] filter, int status,
                                  longint unsigned lo, longint unsigned hi, string what);
    bit [31:0] ts_err;
    bit [31:0] ts_halt;
    bit [31:0] ts;
    bit has_err;
    bit has_halt;
    has_err = find1(ent, TRC_KIND_ERROR, 0, ts_err);
    has_halt =
        find1(ent, TRC_KIND_STATE, 0, ts_halt, 1, {13'b0, 3'(RING_RUNNING), 1'b0, 3'(RING_HALTED)});
    if (filter[TRC_KIND_ERROR] && filter[TRC_FILTER_RING_LSB]) begin
      vtm_tb_report::check(has_err, $sformatf("%s: no single ERROR entry of ring 0", what));
      if (has_err) begin
        check_window(ts_err, lo, hi, {what, ": ERROR"});
        check_before(ent, TRC_KIND_START, 0, ts_err, what);
        check_before(ent, TRC_KIND_DESC, 0, ts_err, what);
        check_before(ent, TRC_KIND_TILE, 0, ts_err, what);
        check_before(ent, TRC_KIND_QR_DONE, 0, ts_err, what);
        if (has_halt)
          vtm_tb_report::check(
              ts_err <= ts_halt, $sformatf(
              "%s: ERROR at %0d after the change to HALTED at %0d", what, ts_err, ts_halt));
      end
    end
    if (filter[TRC_KIND_STATE] && filter[TRC_FILTER_RING_LSB]) begin
      vtm_tb_report::check(has_halt, $sformatf("%s: no single change to HALTED of ring 0", what));
      if (has_halt) check_window(ts_halt, lo, hi, {what, ": STATE to HALTED"});
    end
    vtm_tb_report::check(status > 0 && status != ST_OK, $sformatf(
                         "%s: the model gives the job status %0d (test error)", what, status));
  endfunction

  // A job that fails on an H or y read (kind 3, 4) or an LLR write (kind 5) on ring 0; with
  // other, a clean job on ring 1 at the same time.
  task job_err(int unsigned kind, bit [1:0] resp, bit [31:0] filter, bit other, string what);
    vtm_job j;
    vtm_job o;
    vtm_job jobs[$];
    vtm_addr_t a;
    vtm_trc_entry_t ent[$];
    int unsigned vec;
    int unsigned idx;
    int unsigned idx1;
    int status;
    int ost;
    longint unsigned t_seen;
    j   = dbg_job(0, 0, -1, 0, 0, drng.range(8, 16), 0, 3);
    vec = drng.range(1, j.count - 2);
    case (kind)
      3: a = j.h_base + vtm_addr_t'((vec / j.g) * j.h_stride + 4 * drng.range(0, j.nr * j.nt - 1));
      4: a = j.y_base + vtm_addr_t'(vec * j.y_stride + 4 * drng.range(0, j.nr - 1));
      default: a = j.llr_base + vtm_addr_t'(vec * j.nt * j.m() + drng.range(0, j.nt * j.m() - 1));
    endcase
    trace_begin(filter);
    env.sb.add_window(a, 1, kind >= 5, resp);
    env.cov.sample_err(kind, resp);
    idx = env.regs.ring_prod[0];
    log_begin(0, j);
    jobs.push_back(j);
    env.seq.submit(0, jobs);
    if (other) begin
      o = dbg_job(0, 0, -1, 0, 0, drng.range(1, 8), 0, 3);
      log_begin(1, o);
      idx1 = env.regs.ring_prod[1];
      jobs.delete();
      jobs.push_back(o);
      env.seq.submit(1, jobs);
    end
    finish_rings(other ? 8'h03 : 8'h01);
    t_seen = env.ctl.cycle;
    void'(model_job(0, idx, status));
    log_evt(0, TRC_KIND_ERROR, j.tag[15:0], 20'(status));
    log_state(0, RING_HALTED);
    if (other) begin
      void'(model_job(1, idx1, ost));
      log_evt(1, ost == ST_OK ? TRC_KIND_DONE : TRC_KIND_ERROR, o.tag[15:0], 20'(ost));
    end
    readout(filter, what, ent);
    check_err_entries(ent, filter, status, kind >= 5 ? t_wr_err : t_rd_err, t_seen, what);
    vtm_tb_report::check((kind >= 5 ? t_wr_err : t_rd_err) != 0, $sformatf(
                         "%s: no error response seen on the bus", what));
    vtm_tb_report::check(n_tile[0] > 0, $sformatf("%s: no tile of the failing job seen", what));
    // The ring runs again (trace disabled).
    env.sb.clear_windows();
    env.regs.ring_enable(0);
    ring_state[0] = RING_RUNNING;
    finish_rings(8'h01);
  endtask

  // A descriptor of ring 0 whose read fails (bad = 0, response resp) or that breaks a
  // validation rule (bad = 1); repaired and run once the ring has halted.
  task desc_err(bit bad, bit [1:0] resp, bit [31:0] filter, string what);
    vtm_job j;
    vtm_job jobs[$];
    vtm_trc_entry_t ent[$];
    int unsigned idx;
    int unsigned rule;
    int status;
    bit ok;
    longint unsigned t_seen;
    longint unsigned lo;
    j = dbg_job(0, 0, -1, 0, 0, drng.range(1, 8), 0, 3);
    idx = env.regs.ring_prod[0];
    rule = 0;
    if (bad) begin
      ok = 0;
      for (int n = 0; n < 9 && !ok; n++) begin
        rule = 1 + (drng.range(0, 8) + n) % 9;
        ok   = j.break_rule(rule, drng.range(0, 3), cfg.k_max, cfg.mod_max);
      end
      vtm_tb_report::check(ok, $sformatf("%s: no validation rule can fail (test error)", what));
      env.cov.sample_bad(rule);
      env.cov.sample_err(2, 2);
    end
    trace_begin(filter);
    if (!bad) begin
      env.sb.add_window(env.regs.desc_addr(0, idx), 64, 1'b0, resp);
      env.cov.sample_err(1, resp);
    end
    ring_tag[0] = j.tag[15:0];
    log_evt(0, TRC_KIND_DESC, j.tag[15:0], 0, 0, !bad);
    jobs.push_back(j);
    env.seq.submit(0, jobs);
    lo = env.regs.doorbell_cycle[0];
    finish_rings(8'h01);
    t_seen = env.ctl.cycle;
    void'(model_job(0, idx, status));
    vtm_tb_report::check(status == (bad ? ST_BAD_DESC : ST_DESC_ERR), $sformatf(
                         "%s: the model gives status %0d (test error)", what, status));
    log_evt(0, TRC_KIND_ERROR, j.tag[15:0], 20'(status), 0, !bad);
    log_state(0, RING_HALTED);
    readout(filter, what, ent);
    if (!bad) begin
      vtm_tb_report::check(t_rd_err != 0, $sformatf("%s: no error response seen on the bus", what));
      lo = t_rd_err;
    end
    check_err_entries(ent, filter, status, lo, t_seen, what);
    vtm_tb_report::check(n_tile[0] == 0, $sformatf(
                         "%s: %0d tiles of a descriptor that failed", what, n_tile[0]));
    // Repaired descriptor, ring enabled again: the job runs (trace disabled).
    env.sb.clear_windows();
    if (bad) begin
      j.clear_overrides();
      env.regs.write_desc(0, idx, j);
    end
    env.regs.ring_enable(0);
    ring_state[0] = RING_RUNNING;
    finish_rings(8'h01);
  endtask

  // Ring r aborted while its job runs (three tile commands seen). Interrupt outputs off: the
  // model does not know the abort, so its interrupt events are not compared (top_abort_lanes).
  task abort(int r, bit [31:0] filter, string what);
    vtm_job j;
    vtm_job jobs[$];
    vtm_trc_entry_t ent[$];
    bit [31:0] st;
    bit [31:0] code;
    bit [31:0] irq;
    bit [31:0] rerr;
    bit [31:0] rdone;
    bit [31:0] ts_ab;
    bit [31:0] ts_err;
    bit [31:0] ts_abg;
    bit [31:0] ts_stop;
    bit has_ab;
    bit has_err;
    bit has_abg;
    bit has_stop;
    int unsigned idx;
    int mj;
    int status;
    longint unsigned t0;
    longint unsigned t_ab;
    longint unsigned t_seen;
    env.regs.set_irq_enable(4'b0000);
    j   = dbg_job(4, 4, MOD_QAM16, (cfg.k_max >= 4) ? 4 : cfg.k_max, 4, 256, 0, 3);
    idx = env.regs.ring_prod[r];
    trace_begin(filter);
    log_begin(r, j);
    jobs.push_back(j);
    env.seq.submit(r, jobs);
    mj = model_job(r, idx, status);
    t0 = env.ctl.cycle;
    while (n_tile[r] < 3 && env.ctl.cycle - t0 < 100_000) @(env.ctl.cb);
    env.regs.wr(env.regs.rreg(r, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[r]), 8'h05});
    t_ab = env.apb.last_setup_cycle;
    t0   = env.ctl.cycle;
    do begin
      env.regs.rd(env.regs.rreg(r, RR_STATE), st);
      env.cov.sample_state(r, st);
    end while (st != RING_STOPPED && st != RING_HALTED && env.ctl.cycle - t0 < 100_000);
    // Nothing of the ring in flight any more once the bus is quiet.
    wait_axi_quiet();
    t_seen = env.ctl.cycle;
    env.regs.rd(env.regs.rreg(r, RR_ERR_CODE), code);
    vtm_tb_report::check(
        st == RING_STOPPED && code == ST_ABORTED, $sformatf(
        "%s: STATE %0d ERR_CODE %0d, expected STOPPED and %0d", what, st, code, ST_ABORTED));
    log_evt(r, TRC_KIND_ABORT, 0, 0);
    log_state(r, RING_ABORTING);
    log_evt(r, TRC_KIND_ERROR, j.tag[15:0], 20'(ST_ABORTED));
    log_state(r, RING_STOPPED);
    readout(filter, what, ent);
    has_ab = find1(ent, TRC_KIND_ABORT, r, ts_ab);
    has_err = find1(ent, TRC_KIND_ERROR, r, ts_err);
    has_abg = find1(ent, TRC_KIND_STATE, r, ts_abg, 1,
                    {13'b0, 3'(RING_RUNNING), 1'b0, 3'(RING_ABORTING)});
    has_stop = find1(ent, TRC_KIND_STATE, r, ts_stop, 1,
                     {13'b0, 3'(RING_ABORTING), 1'b0, 3'(RING_STOPPED)});
    if (filter[TRC_FILTER_RING_LSB+r]) begin
      if (filter[TRC_KIND_ABORT]) begin
        vtm_tb_report::check(has_ab, $sformatf("%s: no single ABORT entry of ring %0d", what, r));
        if (has_ab) check_window(ts_ab, t_ab, t_seen, {what, ": ABORT"});
      end
      if (filter[TRC_KIND_ERROR]) begin
        vtm_tb_report::check(has_err, $sformatf("%s: no single ERROR entry of ring %0d", what, r));
        if (has_err) begin
          check_window(ts_err, t_ab, t_seen, {what, ": ERROR"});
          check_before(ent, TRC_KIND_TILE, r, ts_err, what);
          check_before(ent, TRC_KIND_QR_DONE, r, ts_err, what);
        end
      end
      if (has_ab && has_err)
        vtm_tb_report::check(
            ts_ab <= ts_err, $sformatf(
            "%s: ABORT at %0d after the aborted job's ERROR at %0d", what, ts_ab, ts_err));
      if (has_ab && has_abg)
        vtm_tb_report::check(ts_ab + 2 >= ts_abg && ts_abg + 2 >= ts_ab, $sformatf(
                             "%s: ABORT at %0d, change to ABORTING at %0d", what, ts_ab, ts_abg));
      if (has_err && has_stop)
        vtm_tb_report::check(
            ts_err <= ts_stop, $sformatf(
            "%s: ERROR at %0d after the change to STOPPED at %0d", what, ts_err, ts_stop));
    end
    // The aborted job against the register chapter; then its expectations leave the model.
    abort_memory(r, idx, mj, j, what);
    env.regs.rd(REG_IRQ_STATUS, irq);
    env.regs.rd(REG_RING_DONE, rdone);
    env.regs.rd(REG_RING_ERR, rerr);
    vtm_tb_report::check(irq[IRQ_JOB_ERR] && rerr[r], $sformatf(
                         "%s: IRQ_STATUS 0x%08h RING_ERR 0x%08h after the abort", what, irq, rerr));
    if (irq != 0) env.regs.wr(REG_IRQ_STATUS, irq);
    if (rdone != 0) env.regs.wr(REG_RING_DONE, rdone);
    if (rerr != 0) env.regs.wr(REG_RING_ERR, rerr);
    vtm_sys_evt_clear();
    env.sb.checked[r] = vtm_sys_ring_counted(r);
  endtask

  // LLR bytes written by the aborted job equal the model's; the status word is ST_ABORTED with
  // the tag; the job's expectations and written bytes leave the model and the memory record.
  function void abort_memory(int r, int unsigned idx, int mj, vtm_job j, string what);
    longint a;
    int value;
    int flag;
    longint base;
    int nbytes;
    int unsigned n_bad;
    bit [31:0] st;
    vtm_addr_t sa;
    vtm_sys_job_llr_area(mj, base, nbytes);
    n_bad = 0;
    for (int i = 0; i < vtm_sys_job_exp_num(mj); i++) begin
      vtm_sys_job_exp_get(mj, i, a, value, flag);
      if (a >= base && a < base + nbytes && flag == SYS_EXP_VALUE && env.mem.was_written(
              vtm_addr_t'(a)
          ) && env.mem.bytes[vtm_addr_t'(a)] != 8'(value))
        n_bad++;
    end
    vtm_tb_report::check(n_bad == 0, $sformatf(
                         "%s: %0d LLR bytes of the aborted job differ from the model", what, n_bad
                         ));
    sa = env.regs.desc_addr(r, idx) + 4 * DW_STATUS;
    st = env.mem.read32(sa);
    vtm_tb_report::check(
        env.mem.was_written(sa) && st == {j.tag[15:0], 12'b0, ST_ABORTED}, $sformatf(
        "%s: status word 0x%08h, expected 0x%08h", what, st, {j.tag[15:0], 12'b0, ST_ABORTED}));
    for (int i = 0; i < vtm_sys_job_exp_num(mj); i++) begin
      vtm_sys_job_exp_get(mj, i, a, value, flag);
      void'(vtm_sys_exp_take(a, value, flag));
      env.mem.written.delete(vtm_addr_t'(a));
    end
    for (int b = 0; b < 4; b++) env.mem.written.delete(sa + vtm_addr_t'(b));
    for (int i = 0; i < nbytes; i++) env.mem.written.delete(vtm_addr_t'(base + i));
  endfunction

  virtual task body();
    bit [31:0] all;
    bit [31:0] r0;
    all = TRC_FILTER_RESET;
    r0  = 32'h1 << TRC_FILTER_RING_LSB;
    start_ref();
    fork
      monitor();
    join_none
    env.regs.set_irq_enable(4'b0011);
    new_ring(0, 4);
    new_ring(1, 4);
    ring_state[0] = RING_RUNNING;
    ring_state[1] = RING_RUNNING;
    job_err(4, AXI_RESP_SLVERR, all, 1, "y read SLVERR");
    job_err(3, AXI_RESP_DECERR, r0 | (32'h1 << TRC_KIND_ERROR) | (32'h1 << TRC_KIND_STATE), 1,
            "H read DECERR, kinds ERROR and STATE of ring 0");
    job_err(5, AXI_RESP_SLVERR, all, 0, "LLR write SLVERR");
    job_err(5, AXI_RESP_DECERR, all & ~(32'h1 << TRC_KIND_ERROR), 0,
            "LLR write DECERR, ERROR not recorded");
    desc_err(0, AXI_RESP_SLVERR, all, "descriptor read SLVERR");
    desc_err(1, AXI_RESP_OKAY, all, "bad descriptor");
    desc_err(0, AXI_RESP_DECERR, all & ~(32'h1 << TRC_KIND_ERROR),
             "descriptor read DECERR, ERROR not recorded");
    desc_err(1, AXI_RESP_OKAY, r0 | (32'h1 << TRC_KIND_DESC) | (32'h1 << TRC_KIND_ERROR),
             "bad descriptor, kinds DESC and ERROR of ring 0");
    abort(0, all, "abort of ring 0");
    abort(1, all & ~(32'h1 << TRC_KIND_ABORT), "abort of ring 1, ABORT not recorded");
  endtask
endclass
