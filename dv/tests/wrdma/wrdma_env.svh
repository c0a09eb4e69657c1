// wrdma_env: the unit's environment: memory, AXI4 subordinate, monitor, scoreboard, job-manager
// model and the two request drivers, advanced one clock cycle at a time from one thread. Each
// cycle: after the falling edge every component drives its outputs for the coming rising edge;
// 500 ps before that edge every component samples (handshakes, pulses, bus content). The run
// ends when every job has completed and the memory is idle, followed by 64 quiet cycles with
// no AXI or pulse activity; then the scoreboard's final checks run.
class wrdma_env;
  virtual tb_wrdma_if vif;
  wrdma_cfg cfg;
  wrdma_mem mem;
  wrdma_axi_slave slave;
  wrdma_scoreboard sb;
  wrdma_jm jm;
  wrdma_vec_driver vdrv;
  wrdma_status_driver sdrv;
  wrdma_axi_mon mon;
  longint unsigned cycle;
  longint unsigned t_end;
  longint unsigned t_act;
  bit verbose;  // +VERBOSE: progress every 5,000 cycles

  function new(virtual tb_wrdma_if vif_i, wrdma_cfg cfg_i);
    vif = vif_i;
    cfg = cfg_i;
    mem = new(cfg.seed);
    slave = new(vif, cfg, mem);
    sb = new(cfg, mem);
    vdrv = new(vif, cfg, sb);
    sdrv = new(vif, cfg, sb);
    jm = new(vif, cfg, mem, sb, vdrv, sdrv);
    vdrv.jm = jm;
    mon = new(vif, cfg, sb, jm);
    verbose = $test$plusargs("VERBOSE");
  endfunction

  function void drive_idle();
    vif.attr_awcache = cfg.awcache;
    vif.attr_awprot = cfg.awprot;
    vif.kill_mask = '0;
    vdrv.drive_idle();
    sdrv.drive_idle();
    slave.drive_idle();
  endfunction

  function bit finished();
    foreach (sb.sts[i]) if (!sb.sts[i].acked) return 1'b0;
    return jm.done() && vdrv.idle() && sdrv.idle() && slave.idle() && sb.ack_q.size() == 0;
  endfunction

  // What is still open: jobs, vectors not retired, bursts not retired, status writes.
  function void dump();
    foreach (jm.act[c]) begin
      wrdma_job j;
      j = jm.act[c];
      if (j == null) continue;
      $display("  open %s: dispatched %0d accepted %0d retired %0d", j.sprint(), j.dispatched,
               j.accepted, j.retired);
      $display("    stopped %0b killed %0b completed %0b", j.stopped, j.killed, j.completed);
      foreach (sb.vecs[i]) begin
        if (sb.vecs[i].job == j && sb.vecs[i].landed != sb.vecs[i].nbytes)
          $display(
              "    %s: state %0d, %0d bytes written",
              sb.vecs[i].sprint(),
              sb.vecs[i].state,
              sb.vecs[i].landed
          );
      end
    end
    foreach (sb.bursts[i]) begin
      if (!sb.bursts[i].retired && sb.bursts[i].kind == WB_LLR)
        $display(
            "  not retired: %s, B %0b in cycle %0d",
            sb.bursts[i].sprint(),
            sb.bursts[i].b_done,
            sb.bursts[i].t_b
        );
    end
    foreach (sb.sts[i]) begin
      if (!sb.sts[i].acked) $display("  not acknowledged: %s", sb.sts[i].sprint());
    end
  endfunction

  task run();
    int unsigned quiet;
    drive_idle();
    // The first cycle is the one after the first falling edge with the reset released.
    do @(negedge vif.clk); while (vif.rst_n !== 1'b1);
    quiet = 0;
    cycle = 0;
    forever begin
      if (cycle > 0) @(negedge vif.clk);
      jm.drive(cycle);
      vdrv.drive(cycle);
      sdrv.drive(cycle);
      slave.drive(cycle);
      #500ps;
      vdrv.sample(cycle);
      sdrv.sample(cycle);
      mon.sample(cycle);
      slave.sample(cycle);
      sb.cycle(cycle);
      cycle++;
      if (verbose && cycle % 5000 == 0) begin
        $display("cycle %0d: jobs %0d started %0d completed, %0d vectors, %0d bursts", cycle,
                 jm.n_started, jm.n_completed, vdrv.n_acc, mon.n_aw);
        $display("  retires %0d/%0d, statuses %0d, memory outstanding %0d", sb.n_ret_burst,
                 sb.n_ret_kill, sb.sts.size(), slave.outstanding());
      end
      if (vif.rob_valid && vif.rob_ready || vif.st_valid && vif.st_ready || vif.awvalid ||
          vif.wvalid || vif.bvalid || vif.ret_valid || vif.ack_valid)
        t_act = cycle;
      if (!finished() && cycle > t_act + STALL_CYCLES) begin
        vtm_tb_report::error(
            $sformatf("cycle %0d: no activity for %0d cycles with work left", cycle, STALL_CYCLES));
        dump();
        break;
      end
      if (finished()) begin
        if (quiet == 0) t_end = cycle;
        mon.quiet = 1'b1;
        quiet++;
        if (quiet >= 64) break;
      end else begin
        quiet = 0;
        mon.quiet = 1'b0;
      end
    end
    sb.final_check();
  endtask
endclass
