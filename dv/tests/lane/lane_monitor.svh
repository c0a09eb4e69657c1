// lane_monitor: drives lane_rob_ready (always 1, or 1 with probability ready_permille per cycle
// for output back-pressure) and passes every accepted vtm_lane_out_t, with the survivor list
// beside it, to the scoreboard as a lane_obs. Checks that a valid output is held (with stable
// data) until it is accepted. Records the cycle and lane-local number of every input FIFO pop
// (the lane keeps input order, so the n-th output belongs to the n-th pop) and counts, per
// lane-local number, the chosen DPs the DP unit hands to the LLR unit, the transfers (cycles)
// that took, and the adjacent pairs of them with equal PEDs.
class lane_monitor;
  virtual tb_lane_if vif;
  mailbox #(lane_obs) got;
  int unsigned ready_permille;
  int unsigned n_got;
  int unsigned hold_errors;
  longint unsigned cycle;
  longint unsigned pops[$];
  int unsigned pop_vids[$];
  int unsigned cdp_n[1<<VID_W];
  int unsigned cdp_x[1<<VID_W];
  int unsigned cdp_eq[1<<VID_W];
  int unsigned cdp_last_ped[1<<VID_W];
  bit cdp_have[1<<VID_W];

  function new(virtual tb_lane_if vif, mailbox#(lane_obs) got);
    this.vif = vif;
    this.got = got;
    ready_permille = 1000;
    n_got = 0;
    hold_errors = 0;
    cycle = 0;
    foreach (cdp_n[v]) begin
      cdp_n[v] = 0;
      cdp_x[v] = 0;
      cdp_eq[v] = 0;
      cdp_last_ped[v] = 0;
      cdp_have[v] = 0;
    end
  endfunction

  function void note_cdp(vtm_lane_cdp_t c);
    int unsigned v;
    v = int'(c.vid);
    cdp_x[v]++;
    for (int p = 0; p < 2; p++) begin
      if (c.valid[p]) begin
        if (cdp_have[v] && int'(c.path[p].ped) == cdp_last_ped[v]) cdp_eq[v]++;
        cdp_last_ped[v] = int'(c.path[p].ped);
        cdp_have[v] = 1;
        cdp_n[v]++;
      end
    end
  endfunction

  task run();
    bit pending;
    vtm_lane_out_t last;
    pending = 0;
    vif.lane_rob_ready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        pending = 0;
        continue;
      end
      if (vif.fifo_pop) begin
        pops.push_back(cycle);
        pop_vids.push_back(int'(vif.fifo_vid));
      end
      if (vif.cdp_valid && vif.cdp_ready) note_cdp(vif.cdp);
      if (pending && (!vif.lane_rob_valid || vif.lane_rob_data != last)) hold_errors++;
      pending = 0;
      if (vif.lane_rob_valid && vif.lane_rob_ready) begin
        lane_obs ob;
        ob = new();
        ob.o = vif.lane_rob_data;
        ob.surv = vif.surv;
        ob.out_cycle = cycle;
        ob.pop_known = pops.size() > 0;
        ob.pop_cycle = 0;
        ob.n_cdp = 0;
        ob.n_cdp_xfers = 0;
        ob.cdp_ties = 0;
        if (ob.pop_known) begin
          int unsigned v;
          ob.pop_cycle = pops.pop_front();
          v = pop_vids.pop_front();
          ob.n_cdp = cdp_n[v];
          ob.n_cdp_xfers = cdp_x[v];
          ob.cdp_ties = cdp_eq[v];
          cdp_n[v] = 0;
          cdp_x[v] = 0;
          cdp_eq[v] = 0;
          cdp_have[v] = 0;
        end
        got.put(ob);
        n_got++;
      end else if (vif.lane_rob_valid) begin
        pending = 1;
        last = vif.lane_rob_data;
      end
      vif.lane_rob_ready <= (($urandom % 1000) < ready_permille);
    end
  endtask
endclass
