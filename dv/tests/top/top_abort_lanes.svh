// top_abort_lanes: corner case of the requirements, a ring abort while tiles of that ring are in
// all four lanes (macro-cell configuration). Ring 0 runs a long job (4 x 4 64-QAM, K = 10, 512
// vectors), ring 1 a job of 64 vectors at the same time. vtm_top's distributor-to-lane valids
// and lane-to-reorder handshakes give, per lane, the vectors of ring 0 inside it; when every
// lane holds one, ring 0 is aborted (CTRL with ABORT, WEIGHT and ENABLE as before).
// The transaction model has no abort, so this test checks ring 0 itself from the register and
// memory chapters, and takes ring 0's expectations out of the model once checked:
// - the kill mask of ring 0 rises while all four lanes hold vectors of ring 0;
// - ring 0 reaches STOPPED with ERR_CODE ST_ABORTED, CONS 1 and DONE_COUNT 1, RING_ERR bit 0 and
//   IRQ_STATUS.JOB_ERR set; the status word is ST_ABORTED with the job tag;
// - every LLR byte of ring 0 in memory equals the model's, the bytes written are a prefix of
//   the LLR area, and none belongs to a vector the reorder buffer released after the kill;
// - every vector of ring 0 dispatched to a tile buffer is counted once in the write DMA's
//   retire reports, and as many entered the lanes;
// ring 1 is checked against the model as usual (LLRs, status word, ring registers).
class top_abort_lanes extends vtm_test_base;
  localparam int unsigned NumLanes = LANES_LIMIT;
  // Monitor state (ring 0)
  int occ[NumLanes];  // vectors of ring 0 inside each lane
  longint unsigned n_disp;  // vectors of ring 0 in tile commands
  longint unsigned n_lane_in;  // vectors of ring 0 into the lanes
  longint unsigned n_retired;  // vectors of ring 0 in retire reports
  longint unsigned n_rob_out;  // vectors of ring 0 released by the reorder buffer
  longint unsigned n_rob_out_at_kill;
  longint unsigned kill_cycle;
  bit kill_seen;
  int occ_at_kill[NumLanes];
  int unsigned n_lanes_full_seen;  // cycles with all four lanes holding ring 0 vectors

  function new(vtm_env env_i, string name_i = "top_abort_lanes");
    super.new(name_i, env_i);
    min_jobs = 1;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 800_000;
  endfunction

  task ring0_monitor();
    bit [NumLanes-1:0] in_v;
    bit [NumLanes-1:0] out_hs;
    bit [RING_W-1:0] in_ring;
    bit [RING_W-1:0] out_ring[NumLanes];
    bit [QR_LIMIT-1:0] cmd_hs;
    bit [RING_W-1:0] cmd_ring;
    int unsigned cmd_nvec;
    bit ret_v;
    bit [CTX_W-1:0] ret_ctx;
    int unsigned ret_n;
    bit rob_hs;
    bit [RING_W-1:0] rob_ring;
    bit [1:0] kill;
    bit all;
    forever begin
      @(negedge env.ctl.clk_i);
      in_v = probe.dist_lane_valid;
      in_ring = probe.dist_lane_tag.ring;
      out_hs = probe.lane_rob_valid & probe.lane_rob_ready;
      for (int l = 0; l < NumLanes; l++) out_ring[l] = probe.lane_rob_tag[l].ring;
      cmd_hs = probe.jm_tb_cmd_valid & probe.jm_tb_cmd_ready;
      cmd_ring = probe.jm_tb_cmd.hdr.ring;
      cmd_nvec = int'(probe.jm_tb_cmd.hdr.nvec);
      ret_v = probe.wr_jm_retire_valid;
      ret_ctx = probe.wr_jm_retire.ctx;
      ret_n = int'(probe.wr_jm_retire.nvec);
      rob_hs = probe.rob_wr_valid & probe.rob_wr_ready;
      rob_ring = probe.rob_wr_tag.ring;
      kill = probe.kill_mask[1:0];
      if (cmd_hs != 0 && cmd_ring == 0) n_disp += cmd_nvec * $countones(cmd_hs);
      for (int l = 0; l < int'(cfg.num_lanes); l++) begin
        if (in_v[l] && in_ring == 0) begin
          occ[l]++;
          n_lane_in++;
        end
        if (out_hs[l] && out_ring[l] == 0) occ[l]--;
      end
      if (ret_v && ret_ctx / 2 == 0) n_retired += ret_n;
      all = 1'b1;
      for (int l = 0; l < int'(cfg.num_lanes); l++) if (occ[l] <= 0) all = 1'b0;
      if (all) n_lanes_full_seen++;
      if (kill != 0 && !kill_seen) begin
        kill_seen = 1'b1;
        kill_cycle = env.ctl.cycle;
        n_rob_out_at_kill = n_rob_out;
        foreach (occ[l]) occ_at_kill[l] = occ[l];
        note_kill();
      end
      // Counted after the kill test: a vector released in the kill cycle counts as after it.
      if (rob_hs && rob_ring == 0) n_rob_out++;
    end
  endtask

  // Hooks of tests that abort ring 0 at another moment (the kill and what must hold at it).
  virtual function void note_kill();
  endfunction

  virtual function bit config_ok();
    if (cfg.testchip)
      vtm_tb_report::error("top_abort_lanes: written for the macro-cell configuration");
    return !cfg.testchip;
  endfunction

  virtual function vtm_job ring0_job();
    return mk(MOD_QAM64, 10, 512);
  endfunction

  virtual function vtm_job ring1_job();
    return mk(MOD_QAM16, 6, 64);
  endfunction

  // Wait for every lane to hold a vector of ring 0.
  virtual task wait_trigger();
    longint unsigned t0;
    t0 = env.ctl.cycle;
    while (n_lanes_full_seen == 0 && env.ctl.cycle - t0 < 100_000) @(env.ctl.cb);
    vtm_tb_report::check(n_lanes_full_seen > 0,
                         "abort: the four lanes never held vectors of ring 0 at the same time");
  endtask

  virtual function void check_at_kill();
    vtm_tb_report::check(
        occ_at_kill[0] > 0 && occ_at_kill[1] > 0 && occ_at_kill[2] > 0 && occ_at_kill[3] > 0,
        $sformatf(
        {
          "abort: at the kill, lanes 0 .. 3 held %0d / %0d / %0d / %0d vectors of ring 0 ",
          "(all must hold one)"
        },
        occ_at_kill[0],
        occ_at_kill[1],
        occ_at_kill[2],
        occ_at_kill[3]
        ));
  endfunction

  // Checks after ring 1 completed.
  virtual function void check_end();
  endfunction

  function vtm_job mk(int unsigned modu, int unsigned k, int unsigned count,
                      int unsigned g = Y_PER_TILE);
    vtm_job j;
    j = env.seq.new_job();
    j.want_nt = 4;
    j.want_nr = 4;
    j.want_modu = int'(modu);
    j.want_k = k;
    j.want_g = g;
    j.want_count = count;
    j.want_flags = 3;
    j.want_compact = 1;
    env.seq.rand_job(j);
    env.seq.place(j);
    return j;
  endfunction

  // Ring 0's job (model job 'mj'): LLR bytes and status word against the model and the abort
  // rules; then its expectations leave the model and its bytes the record of block writes.
  function void check_ring0_memory(int mj, vtm_job j);
    longint a;
    int value;
    int flag;
    longint base;
    int nbytes;
    int unsigned vb;
    int unsigned n_wr;
    int unsigned n_bad;
    int unsigned n_hole;
    longint unsigned last_wr;
    longint unsigned first_gap;
    bit [31:0] st;
    vtm_addr_t sa;
    vtm_sys_job_llr_area(mj, base, nbytes);
    vb = j.nt * j.m();
    n_wr = 0;
    n_bad = 0;
    n_hole = 0;
    first_gap = longint'(nbytes);
    last_wr = 0;
    for (int i = 0; i < nbytes; i++) begin
      if (env.mem.was_written(vtm_addr_t'(base + i))) begin
        n_wr++;
        last_wr = longint'(i) + 1;
        if (longint'(i) > first_gap) n_hole++;
      end else if (first_gap == longint'(nbytes)) begin
        first_gap = longint'(i);
      end
    end
    sa = vtm_addr_t'(j.llr_base) - vtm_addr_t'(base);
    vtm_tb_report::check(sa == 0,
                         "abort: model and job item give different LLR areas (test error)");
    for (int i = 0; i < vtm_sys_job_exp_num(mj); i++) begin
      vtm_sys_job_exp_get(mj, i, a, value, flag);
      if (a >= base && a < base + nbytes && flag == SYS_EXP_VALUE && env.mem.was_written(
              vtm_addr_t'(a)
          ) && env.mem.bytes[vtm_addr_t'(a)] != 8'(value)) begin
        if (n_bad == 0)
          vtm_tb_report::error($sformatf(
                               {
                                 "abort: ring 0 LLR byte at 0x%010h (vector %0d) is 0x%02h, ",
                                 "model 0x%02h"
                               },
                               a,
                               (a - base) / vb,
                               env.mem.bytes[vtm_addr_t'(a)],
                               value
                               ));
        n_bad++;
      end
    end
    vtm_tb_report::check(n_bad == 0, $sformatf(
                         "abort: %0d LLR bytes of ring 0 differ from the model", n_bad));
    vtm_tb_report::check(n_hole == 0, $sformatf(
                         {
                           "abort: ring 0 LLR bytes written are no prefix of the area ",
                           "(%0d after the first gap at byte %0d)"
                         },
                         n_hole,
                         first_gap
                         ));
    vtm_tb_report::check(last_wr <= n_rob_out_at_kill * vb, $sformatf(
                         {
                           "abort: ring 0 LLRs written up to vector %0d, ",
                           "the reorder buffer released %0d before the kill"
                         },
                         (last_wr + vb - 1) / vb,
                         n_rob_out_at_kill
                         ));
    vtm_tb_report::check(n_wr < nbytes, "abort: every LLR of ring 0 was written (nothing killed)");
    vtm_tb_report::info($sformatf(
                        {
                          "abort: ring 0 wrote %0d of %0d vectors' LLRs (%0d bytes); ",
                          "%0d released by the reorder buffer before the kill"
                        },
                        last_wr / vb,
                        j.count,
                        n_wr,
                        n_rob_out_at_kill
                        ));
    sa = env.regs.desc_addr(0, 0) + 4 * DW_STATUS;
    st = env.mem.read32(sa);
    vtm_tb_report::check(env.mem.was_written(sa) && st == {j.tag[15:0], 12'b0, ST_ABORTED},
                         $sformatf(
                         "abort: ring 0 status word 0x%08h (%s), expected 0x%08h",
                         st,
                         env.mem.was_written(
                             sa
                         ) ? "written" : "not written",
                         {
                           j.tag[15:0], 12'b0, ST_ABORTED
                         }
                         ));
    // The model predicts the job as completed: its expectations end here.
    for (int i = 0; i < vtm_sys_job_exp_num(mj); i++) begin
      vtm_sys_job_exp_get(mj, i, a, value, flag);
      void'(vtm_sys_exp_take(a, value, flag));
      env.mem.written.delete(vtm_addr_t'(a));
    end
    for (int b = 0; b < 4; b++) env.mem.written.delete(sa + vtm_addr_t'(b));
    for (int i = 0; i < nbytes; i++) env.mem.written.delete(vtm_addr_t'(base + i));
  endfunction

  virtual task body();
    vtm_job j0;
    vtm_job j1;
    vtm_job q[$];
    bit [31:0] st;
    bit [31:0] cons;
    bit [31:0] code;
    bit [31:0] dc;
    bit [31:0] irq;
    bit [31:0] rerr;
    bit [31:0] rdone;
    bit [31:0] regs[6];
    longint unsigned t0;
    int mj;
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
    if (!config_ok()) return;
    // Interrupt outputs disabled: completion by polling, so that ring 0's abort events never
    // reach the scoreboard's interrupt bookkeeping; IRQ_STATUS is read and checked here.
    env.regs.set_irq_enable(4'b0000);
    fork
      ring0_monitor();
    join_none
    new_ring(0, 4);
    new_ring(1, 4);
    j0 = ring0_job();
    j1 = ring1_job();
    mj = int'(vtm_sys_job_num());
    q.push_back(j0);
    env.seq.submit(0, q);
    q.delete();
    q.push_back(j1);
    env.seq.submit(1, q);
    wait_trigger();
    env.regs.wr(env.regs.rreg(0, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[0]), 8'h05});
    t0 = env.ctl.cycle;
    do begin
      env.regs.rd(env.regs.rreg(0, RR_STATE), st);
      env.cov.sample_state(0, st);
    end while (st != RING_STOPPED && st != RING_HALTED && env.ctl.cycle - t0 < 100_000);
    vtm_tb_report::check(kill_seen, "abort: the kill mask of ring 0 never rose");
    vtm_tb_report::info($sformatf(
                        {
                          "abort: kill mask of ring 0 at cycle %0d with %0d / %0d / %0d / %0d ",
                          "vectors of ring 0 in lanes 0 .. 3"
                        },
                        kill_cycle,
                        occ_at_kill[0],
                        occ_at_kill[1],
                        occ_at_kill[2],
                        occ_at_kill[3]
                        ));
    check_at_kill();
    // Ring 0 against the abort rules of the register chapter.
    env.regs.rd(env.regs.rreg(0, RR_CONS), cons);
    env.regs.rd(env.regs.rreg(0, RR_ERR_CODE), code);
    env.regs.rd(env.regs.rreg(0, RR_DONE_COUNT), dc);
    vtm_tb_report::check(st == RING_STOPPED, $sformatf(
                         "abort: ring 0 STATE %0d, expected STOPPED", st));
    vtm_tb_report::check(code == ST_ABORTED, $sformatf(
                         "abort: ring 0 ERR_CODE %0d, expected %0d", code, ST_ABORTED));
    vtm_tb_report::check(cons == 1, $sformatf("abort: ring 0 CONS %0d, expected 1", cons));
    vtm_tb_report::check(dc == 1, $sformatf("abort: ring 0 DONE_COUNT %0d, expected 1", dc));
    // Ring 1 completes as the model predicts (polling).
    env.regs.wait_rings(8'h02, 1'b0, 400_000);
    repeat (200) @(env.ctl.cb);
    vtm_tb_report::check(env.slave.idle(), "abort: AXI transactions still open at the end");
    check_end();
    vtm_tb_report::info($sformatf(
                        {
                          "abort: ring 0 vectors: %0d dispatched to tile buffers, %0d into lanes, ",
                          "%0d retired"
                        },
                        n_disp,
                        n_lane_in,
                        n_retired
                        ));
    vtm_tb_report::check(n_disp > 0 && n_disp == n_retired, $sformatf(
                         "abort: %0d vectors of ring 0 dispatched, %0d retired", n_disp, n_retired
                         ));
    vtm_tb_report::check(
        n_lane_in == n_disp, $sformatf(
        "abort: %0d vectors of ring 0 dispatched, %0d entered the lanes", n_disp, n_lane_in));
    foreach (occ[l])
      vtm_tb_report::check(occ[l] == 0, $sformatf(
                           "abort: lane %0d still holds %0d vectors of ring 0", l, occ[l]));
    vtm_sys_job_get(mj, ring, index, desc, status, counted, nt, nr, modu, k, g, count);
    vtm_tb_report::check(ring == 0 && index == 0, $sformatf(
                         "abort: model job %0d is ring %0d index %0d (test error)", mj, ring, index
                         ));
    check_ring0_memory(mj, j0);
    // Ring 1's registers against the model.
    env.regs.rd(env.regs.rreg(1, RR_CONS), regs[0]);
    env.regs.rd(env.regs.rreg(1, RR_STATE), regs[1]);
    env.regs.rd(env.regs.rreg(1, RR_ERR_CODE), regs[2]);
    env.regs.rd(env.regs.rreg(1, RR_ERR_ADDR_LO), regs[3]);
    env.regs.rd(env.regs.rreg(1, RR_ERR_ADDR_HI), regs[4]);
    env.regs.rd(env.regs.rreg(1, RR_DONE_COUNT), regs[5]);
    env.sb.on_done_count(1, regs[5]);
    env.sb.check_ring(1, regs[0], regs[1], regs[2], regs[3], regs[4], regs[5]);
    // Interrupt status: the abort's JOB_ERR on ring 0, JOB_DONE from both rings' jobs.
    env.regs.rd(REG_IRQ_STATUS, irq);
    env.regs.rd(REG_RING_DONE, rdone);
    env.regs.rd(REG_RING_ERR, rerr);
    vtm_tb_report::check(
        irq[IRQ_JOB_ERR] && rerr == 32'h1, $sformatf(
        "abort: IRQ_STATUS 0x%08h RING_ERR 0x%08h, expected JOB_ERR and ring 0", irq, rerr));
    vtm_tb_report::check(
        rdone[1] && irq[IRQ_JOB_DONE], $sformatf(
        "abort: IRQ_STATUS 0x%08h RING_DONE 0x%08h, expected JOB_DONE of ring 1", irq, rdone));
    vtm_tb_report::check(!env.irqmon.seen_done_high && !env.irqmon.seen_err_high,
                         "abort: an interrupt output rose with IRQ_ENABLE 0");
    if (irq != 0) env.regs.wr(REG_IRQ_STATUS, irq);
    if (rdone != 0) env.regs.wr(REG_RING_DONE, rdone);
    if (rerr != 0) env.regs.wr(REG_RING_ERR, rerr);
    env.regs.rd_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clear");
    vtm_sys_evt_clear();
    // Ring 0's completion as the model counts it (the abort is checked above instead).
    env.sb.checked[0] = vtm_sys_ring_counted(0);
  endtask
endclass
