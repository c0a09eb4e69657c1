// lane_scoreboard: predicts every sent vector with vtm_model_detect (DPI) and compares each lane
// output with the oldest outstanding prediction (the lane delivers in input order, specification
// section "Interval and latency contract"): the tag (killed excepted), every LLR byte (bytes at
// and above NT*m must be 0), dp_used and relaxed_fills. tag.killed must be set when it was set at
// dispatch or the context's kill-mask bit was high on every cycle the vector was in the lane
// (the lane samples the mask once, inside that time), must be clear when the bit was never high
// and may be either otherwise. With lat_check set (isolated vectors, no back-pressure) it
// also compares each vector's latency, send to output, with the specification's target.
class lane_scoreboard;
  virtual tb_lane_if vif;
  mailbox #(lane_item) sent;
  mailbox #(vtm_lane_out_t) got;
  lane_kill_driver kill;
  lane_item pending[$];
  longint unsigned cycle;
  int unsigned errors;
  int unsigned n_checked;
  int unsigned n_killed;
  int unsigned worst_lat_excess;  // largest latency minus its target, when above 0
  int unsigned worst_lat;  // largest latency seen with lat_check set
  bit lat_check;

  function new(virtual tb_lane_if vif, mailbox#(lane_item) sent, mailbox#(vtm_lane_out_t) got,
               lane_kill_driver kill);
    this.vif = vif;
    this.sent = sent;
    this.got = got;
    this.kill = kill;
    cycle = 0;
    errors = 0;
    n_checked = 0;
    n_killed = 0;
    worst_lat_excess = 0;
    worst_lat = 0;
    lat_check = 0;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("SCOREBOARD ERROR: %s", msg);
  endfunction

  // Latency target of the specification: 2 NT (I + 6) + (I - 1) + 20, I = max(K, 4).
  static function int unsigned lat_target(int unsigned nt, int unsigned k);
    int unsigned ii;
    ii = (k < 4) ? 4 : k;
    return 2 * nt * (ii + 6) + (ii - 1) + 20;
  endfunction

  function void compare(lane_item it, vtm_lane_out_t o);
    vtm_vec_tag_t t_exp;
    vtm_vec_tag_t t_got;
    int unsigned  nb;
    int unsigned  lat;
    t_exp = it.tag;
    t_got = o.tag;
    t_exp.killed = 1'b0;
    t_got.killed = 1'b0;
    if (t_got != t_exp) error($sformatf("tag %p, expected %p (%s)", o.tag, it.tag, it.sprint()));
    if (it.tag.killed && !o.tag.killed)
      error({"killed at dispatch, output not killed: ", it.sprint()});
    if (!it.tag.killed && !it.kill_seen && o.tag.killed)
      error({"killed without a kill: ", it.sprint()});
    if (it.kill_always && !o.tag.killed)
      error({"kill mask held, output not killed: ", it.sprint()});
    if (o.tag.killed) n_killed++;
    nb = it.nt * it.mbits();
    for (int b = 0; b < LLR_PER_VEC_MAX; b++) begin
      int want;
      want = (b < int'(nb)) ? it.exp_llr[b] : 0;
      if (int'($signed(o.llr[b])) != want) begin
        error($sformatf(
              "LLR byte %0d = %0d, model %0d (%s)", b, $signed(o.llr[b]), want, it.sprint()));
      end
    end
    if (int'(o.dp_used) != it.exp_counts[0] || int'(o.relaxed_fills) != it.exp_counts[1]) begin
      error($sformatf(
            "counters %0d/%0d, model %0d/%0d (%s)",
            o.dp_used,
            o.relaxed_fills,
            it.exp_counts[0],
            it.exp_counts[1],
            it.sprint()
            ));
    end
    lat = int'(cycle - it.sent_cycle);
    if (lat_check) begin
      if (lat > worst_lat) worst_lat = lat;
      if (lat > lat_target(it.nt, it.k) && lat - lat_target(it.nt, it.k) > worst_lat_excess) begin
        worst_lat_excess = lat - lat_target(it.nt, it.k);
      end
    end
    n_checked++;
  endfunction

  task run();
    forever begin
      lane_item it;
      vtm_lane_out_t o;
      @(posedge vif.clk);
      cycle++;
      while (sent.try_get(
          it
      )) begin
        it.sent_cycle = cycle;
        if (it.predict() != 0) error({"reference model rejected ", it.sprint()});
        pending.push_back(it);
        kill.outstanding[it.tag.ctx]++;
      end
      foreach (pending[n]) begin
        if (vif.kill_mask[pending[n].tag.ctx]) pending[n].kill_seen = 1;
        else pending[n].kill_always = 0;
      end
      while (got.try_get(
          o
      )) begin
        if (pending.size() == 0) begin
          error("output without an outstanding vector");
          continue;
        end
        it = pending.pop_front();
        compare(it, o);
        kill.outstanding[it.tag.ctx]--;
      end
    end
  endtask
endclass
