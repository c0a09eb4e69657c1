// top_dbg_base: frame of the debug-unit tests: the debug register access (vtm_dbg_regs), the
// testbench's AXI counts (vtm_dbg_axi_ref), jobs with a unique job tag, and the trace event log
// that the testbench keeps of what it makes happen (descriptors it submitted, their tiles, the
// jobs' completion as the model predicts it, the ring state changes it caused), with the
// comparison of a trace read-out against that log.
typedef struct {
  bit [3:0]  kind;
  bit [2:0]  ring;
  bit [15:0] tag;
  bit [19:0] arg;
  bit        arg_any_low;  // START: only arg[19:1] (the ring) is known
  bit        tag_any;      // the tag is not defined (a descriptor whose read failed)
} vtm_trc_exp_t;

class top_dbg_base extends vtm_test_base;
  vtm_dbg_regs dbg;
  vtm_dbg_axi_ref aref;
  vtm_rng drng;
  int unsigned tag_next;
  vtm_trc_exp_t exp_log[$];
  bit [2:0] ring_state[RINGS_LIMIT];  // state before the next change the test causes

  function new(string name_i, vtm_env env_i);
    super.new(name_i, env_i);
    dbg = new(env_i.regs, env_i.cfg);
    aref = new(env_i.axi_vif, env_i.cfg);
    drng = new(64'(env_i.cfg.seed) * 64'd4099 + 64'd11);
    tag_next = 16'h0101 + (env_i.cfg.seed % 97);
    foreach (ring_state[i]) ring_state[i] = RING_IDLE;
  endfunction

  task start_ref();
    fork
      aref.run();
    join_none
  endtask

  // A job of the given sizes (0 / -1: random) with flags {step, capture} and a job tag whose low
  // 16 bits are unique in the test.
  function vtm_job dbg_job(int unsigned nt, int unsigned nr, int modu, int unsigned k,
                           int unsigned g, int unsigned count, int flags23 = 0, int flags01 = 2);
    vtm_job j;
    j = env.seq.new_job();
    j.want_nt = nt;
    j.want_nr = nr;
    j.want_modu = modu;
    j.want_k = k;
    j.want_g = g;
    j.want_count = count;
    j.want_flags23 = flags23;
    j.want_flags = flags01;
    j.want_compact = 1;
    env.seq.rand_job(j);
    j.tag = {16'(drng.range(0, 65535)), 16'(tag_next)};
    tag_next++;
    env.seq.place(j);
    return j;
  endfunction

  function int unsigned tiles_of(vtm_job j);
    return (int'(j.count) + int'(j.g) - 1) / int'(j.g);
  endfunction

  // Events a job of ring r leaves in the trace when it completes with ST_OK.
  function void log_job(int r, vtm_job j);
    vtm_trc_exp_t e;
    e.ring = 3'(r);
    e.tag = j.tag[15:0];
    e.arg_any_low = 0;
    e.kind = TRC_KIND_DESC;
    e.arg = 0;
    exp_log.push_back(e);
    e.kind = TRC_KIND_START;
    e.arg = 20'(2 * r);
    e.arg_any_low = 1;
    exp_log.push_back(e);
    e.arg_any_low = 0;
    for (int unsigned t = 0; t < tiles_of(j); t++) begin
      e.kind = TRC_KIND_TILE;
      e.arg  = 20'(t * j.g);
      exp_log.push_back(e);
      e.kind = TRC_KIND_QR_DONE;
      exp_log.push_back(e);
    end
    e.kind = TRC_KIND_DONE;
    e.arg  = 20'(ST_OK);
    exp_log.push_back(e);
  endfunction

  function void log_state(int r, bit [2:0] new_state);
    vtm_trc_exp_t e;
    e.ring = 3'(r);
    e.tag = 0;
    e.arg_any_low = 0;
    e.kind = TRC_KIND_STATE;
    e.arg = {13'b0, ring_state[r], 1'b0, new_state};
    exp_log.push_back(e);
    ring_state[r] = new_state;
  endfunction

  // Jobs of a ring, each logged.
  task submit_logged(int r, vtm_job jobs[$]);
    foreach (jobs[i]) log_job(r, jobs[i]);
    env.seq.submit(r, jobs);
  endtask

  // Ring set-up and enable with the state change logged (the ring was configurable).
  task ring_logged(int r, int unsigned size, int unsigned weight = 1);
    new_ring(r, size, weight);
    log_state(r, RING_RUNNING);
  endtask

  function bit filt_pass(vtm_trc_exp_t e, bit [31:0] filter);
    return filter[TRC_FILTER_KIND_LSB+e.kind] && filter[TRC_FILTER_RING_LSB+e.ring];
  endfunction

  function bit trc_match(vtm_trc_exp_t e, vtm_trc_entry_t t);
    if (e.kind != t.kind || e.ring != t.ring || (!e.tag_any && e.tag != t.tag)) return 0;
    if (e.arg_any_low) return e.arg[19:1] == t.arg[19:1];
    return e.arg == t.arg;
  endfunction

  // Compare a read-out with the log (events that pass filter). Every entry must be an event of
  // the log, taken once; an entry's timestamp is at most NCLS - 1 below the previous one's (the
  // arbiter's order); the events of one job keep
  // their order (DESC, START, each tile's TILE then QR_DONE on one engine, DONE); a kind that
  // carries no engine has ENGINE 0, and STATE and ABORT carry tag 0. Returns the number of
  // logged events that passing the filter were not found (lost: dropped, or not written).
  function int unsigned trace_compare(vtm_trc_entry_t ent[$], bit [31:0] filter, string what);
    vtm_trc_exp_t pend[$];
    int unsigned nbad;
    bit found;
    bit [31:0] ts_of[string];
    bit eng_of[string];
    string key;
    string pre;
    nbad = 0;
    foreach (exp_log[i]) if (filt_pass(exp_log[i], filter)) pend.push_back(exp_log[i]);
    foreach (ent[i]) begin
      found = 0;
      foreach (pend[p]) begin
        if (trc_match(pend[p], ent[i])) begin
          pend.delete(p);
          found = 1;
          break;
        end
      end
      if (!found) begin
        nbad++;
        if (nbad <= 5)
          vtm_tb_report::error($sformatf(
                               "%s: trace entry %0d (%s) is no event the testbench made happen",
                               what,
                               i,
                               dbg.trc_str(
                                   ent[i]
                               )
                               ));
      end
      vtm_tb_report::check(
          filter[TRC_FILTER_KIND_LSB+ent[i].kind] && filter[TRC_FILTER_RING_LSB+ent[i].ring],
          $sformatf(
          "%s: entry %0d (%s) is not passed by TRACE_FILTER 0x%08h",
          what,
          i,
          dbg.trc_str(
              ent[i]
          ),
          filter
          ));
      // Entries are written in the arbiter's order, not in time order: an event waits in its
      // class register at most one cycle per other class, so an entry's timestamp is at most
      // NCLS - 1 below the previous entry's (NCLS = 6 + 2 NUM_QR classes, register chapter).
      if (i > 0)
        vtm_tb_report::check(ent[i].ts + 32'(5 + 2 * cfg.num_qr) >= ent[i-1].ts, $sformatf(
                             "%s: entry %0d timestamp %0d more than %0d below entry %0d's %0d",
                             what,
                             i,
                             ent[i].ts,
                             5 + 2 * cfg.num_qr,
                             i - 1,
                             ent[i-1].ts
                             ));
      if (!(ent[i].kind inside {TRC_KIND_TILE, TRC_KIND_QR_DONE, TRC_KIND_REP_DONE}))
        vtm_tb_report::check(!ent[i].engine, $sformatf(
                             "%s: entry %0d (%s) has ENGINE set", what, i, dbg.trc_str(ent[i])));
      if (ent[i].kind inside {TRC_KIND_TILE, TRC_KIND_QR_DONE})
        vtm_tb_report::check(int'(ent[i].engine) < int'(cfg.num_qr), $sformatf(
                             "%s: entry %0d (%s): no such engine", what, i, dbg.trc_str(ent[i])));
      key = $sformatf(
          "%0d/%0d/%0d/%0d",
          ent[i].ring,
          ent[i].tag,
          ent[i].kind,
          ent[i].kind == TRC_KIND_START ? 0 : ent[i].arg
      );
      ts_of[key] = ent[i].ts;
      eng_of[key] = ent[i].engine;
    end
    // Order within each job, where both events were recorded.
    foreach (exp_log[i]) begin
      if (exp_log[i].kind == TRC_KIND_DESC || exp_log[i].kind == TRC_KIND_STATE) continue;
      key = $sformatf(
          "%0d/%0d/%0d/%0d",
          exp_log[i].ring,
          exp_log[i].tag,
          exp_log[i].kind,
          exp_log[i].kind == TRC_KIND_START ? 0 : exp_log[i].arg
      );
      if (exp_log[i].kind == TRC_KIND_QR_DONE)
        pre = $sformatf(
            "%0d/%0d/%0d/%0d", exp_log[i].ring, exp_log[i].tag, TRC_KIND_TILE, exp_log[i].arg
        );
      else if (exp_log[i].kind == TRC_KIND_START)
        pre = $sformatf("%0d/%0d/%0d/0", exp_log[i].ring, exp_log[i].tag, TRC_KIND_DESC);
      else pre = $sformatf("%0d/%0d/%0d/0", exp_log[i].ring, exp_log[i].tag, TRC_KIND_START);
      if (!ts_of.exists(key) || !ts_of.exists(pre)) continue;
      vtm_tb_report::check(
          ts_of[pre] <= ts_of[key], $sformatf(
          "%s: event %s at %0d before event %s at %0d", what, key, ts_of[key], pre, ts_of[pre]));
      if (exp_log[i].kind == TRC_KIND_QR_DONE)
        vtm_tb_report::check(eng_of[pre] == eng_of[key], $sformatf(
                             "%s: tile %s dispatched to engine %0d, delivered by engine %0d",
                             what,
                             key,
                             eng_of[pre],
                             eng_of[key]
                             ));
    end
    vtm_tb_report::check(nbad == 0, $sformatf(
                         "%s: %0d of %0d entries are not events of the log", what, nbad, ent.size()
                         ));
    return pend.size();
  endfunction

  // Wait until the AXI port has been quiet for 64 cycles in a row.
  task wait_axi_quiet(longint unsigned max_cycles = 200_000);
    int unsigned q;
    longint unsigned t0;
    q  = 0;
    t0 = env.ctl.cycle;
    while (q < 64 && env.ctl.cycle - t0 < max_cycles) begin
      @(env.ctl.cb);
      if (aref.quiet() && env.slave.idle()) q++;
      else q = 0;
    end
    vtm_tb_report::check(q >= 64, "AXI port not quiet within the time limit");
  endtask
endclass
