// top_dbg_step: single-step by descriptor flag 3. A job with the flag (compact layout, G vectors
// per tile, T tiles) on ring 0: before any STEP write no y vector of the job is read; after
// the n-th STEP write (and a quiet period) the job's y reads cover exactly its first n tiles
// (to the bus beat), the ring reads RUNNING, CONS and DONE_COUNT have not moved. Meanwhile jobs
// on ring 1 complete and are compared (other rings keep running). After the last STEP the job
// completes with LLRs bit-exact against the model. Then a job without the flag on the same
// ring runs through without STEP writes. Test-chip and macro-cell.
class top_dbg_step extends top_dbg_base;
  function new(vtm_env env_i);
    super.new("top_dbg_step", env_i);
    min_jobs = 6;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 3_000_000;
  endfunction

  virtual task body();
    vtm_job jobs[$];
    vtm_job j;
    vtm_job o;
    bit [31:0] v;
    vtm_addr_t y_end;
    vtm_addr_t want;
    vtm_addr_t bb;
    int unsigned ntiles;
    bit two_rings;
    start_ref();
    bb = vtm_addr_t'(cfg.beat_bytes());
    two_rings = cfg.num_rings > 1;
    new_ring(0, 4, 2);
    if (two_rings) new_ring(1, 6);
    for (int rep = 0; rep < 2; rep++) begin
      j = dbg_job(0, 0, -1, 0, 1 + rep * 2, 4 + rep * 5, 2);
      ntiles = tiles_of(j);
      jobs.delete();
      jobs.push_back(j);
      env.seq.submit(0, jobs);
      env.wait_cycles(3000);
      for (int n = 0; n <= int'(ntiles); n++) begin
        if (n > 0) begin
          env.regs.wr(env.regs.rreg(0, RR_CTRL), {20'b0, 4'(env.regs.ring_weight[0]), 8'h11});
          env.wait_cycles(3000);
        end
        if (two_rings && n % 2 == 0) begin
          // Ring 1 runs while ring 0 waits for STEP.
          jobs.delete();
          for (int q = 0; q < 2; q++) jobs.push_back(dbg_job(0, 0, -1, 0, 0, drng.range(1, 12)));
          env.seq.submit(1, jobs);
          env.regs.wait_rings(RINGS_LIMIT'(2), 0, 300_000);
        end
        if (n == int'(ntiles)) break;
        y_end = aref.read_end_within(j.y_base, j.y_base + vtm_addr_t'(j.y_span()));
        want  = j.y_base + vtm_addr_t'(((n * j.g < j.count) ? n * j.g : j.count) * j.y_stride);
        if (n > 0) begin
          vtm_tb_report::check(y_end >= want && y_end <= ((want + bb - 1) & ~(bb - 1)), $sformatf(
                               {
                                 "step %0d of %0d (%s): y read up to 0x%010h, ",
                                 "tiles so far end at 0x%010h"
                               },
                               n,
                               ntiles,
                               j.sprint(),
                               y_end,
                               want
                               ));
        end else begin
          vtm_tb_report::check(
              y_end == j.y_base, $sformatf(
              "before the first STEP: y read up to 0x%010h (base 0x%010h)", y_end, j.y_base));
        end
        env.regs.rd_check(env.regs.rreg(0, RR_STATE), RING_RUNNING, "ring 0 STATE between steps");
        env.regs.rd(env.regs.rreg(0, RR_CONS), v);
        vtm_tb_report::check(
            v == env.sb.checked[0], $sformatf(
            "ring 0 CONS %0d between steps, %0d jobs done before", v, env.sb.checked[0]));
        env.regs.rd_check(env.regs.rreg(0, RR_DONE_COUNT), env.sb.checked[0],
                          "ring 0 DONE_COUNT between steps");
      end
      finish_rings(RINGS_LIMIT'(two_rings ? 3 : 1), 0);
    end
    // Without the flag the same ring needs no STEP.
    jobs.delete();
    jobs.push_back(dbg_job(0, 0, -1, 0, 1, 6, 0));
    env.seq.submit(0, jobs);
    finish_rings(RINGS_LIMIT'(1), 0, 100_000);
  endtask
endclass
