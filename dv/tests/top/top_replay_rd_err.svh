// top_replay_rd_err: read errors in groups that span several tiles (both configurations). Ring 0
// runs three jobs with G = 16 (one TILE_H and three TILE_Y tiles per group); one of them meets
// a read error window of the memory (SLVERR or DECERR) on:
//   a y vector inside a middle TILE_Y tile (a group's sixth to eleventh vector), a y vector of a
//   group's last TILE_Y tile (its fourteenth or fifteenth), or the H of a group (its TILE_H tile,
//   after which the group's TILE_Y tiles are killed with it).
// Ring 1 runs clean jobs with G from 5 to 20 at the same time. After the halt the ring registers,
// status words, ERR_ADDR (a failing burst of the job on the bus) and interrupts are checked
// against the model, the other ring's jobs bit for bit, and every record entry and R store entry
// must be free once both rings are idle; then the window is removed, ring 0 re-enabled, its
// remaining jobs complete and the entries are free again.
class top_replay_rd_err extends vtm_test_base;
  vtm_rng rng;
  int unsigned n_jobs;

  function new(vtm_env env_i);
    super.new("top_replay_rd_err", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 4_000_000;
  endfunction

  // err_ring: y vectors in a run or with a gap (never overlapping or at one address) and NR of 2
  // or more, so that a failing beat holds y samples of one tile only (the window's tile).
  function vtm_job mk(int unsigned g, int unsigned count, bit err_ring = 0);
    vtm_job j;
    j = env.seq.new_job();
    if (err_ring) begin
      j.want_nr = rng.range(2, 4);
      j.want_y_mode = int'(rng.range(0, 1));
    end
    j.want_g = g;
    j.want_count = count;
    j.want_h_mode = 0;
    j.want_flags = 3;
    env.seq.rand_job(j);
    env.seq.place(j);
    n_jobs++;
    return j;
  endfunction

  // kind: 0 y in a middle TILE_Y tile, 1 y in a group's last TILE_Y tile, 2 H of a group.
  task scenario(int unsigned kind, bit [1:0] resp, int unsigned pos);
    vtm_job jobs[$];
    vtm_job other[$];
    vtm_job j;
    vtm_addr_t a;
    int unsigned grp;
    int unsigned vec;
    bit two;
    two = cfg.num_rings > 1;
    new_ring(0, 4);
    if (two) new_ring(1, 4);
    for (int n = 0; n < 3; n++) jobs.push_back(mk(16, rng.range(40, 64), 1'b1));
    j   = jobs[pos];
    // A group of the job that is whole (16 vectors), not the first.
    grp = rng.range(1, j.count / 16 - 1);
    case (kind)
      0: vec = grp * 16 + rng.range(5, 10);
      1: vec = grp * 16 + rng.range(13, 14);
      default: vec = grp * 16;
    endcase
    if (kind == 2) a = j.h_base + vtm_addr_t'(grp * j.h_stride + 4 * rng.range(0, j.nr * j.nt - 1));
    else a = j.y_base + vtm_addr_t'(vec * j.y_stride + 4 * rng.range(0, j.nr - 1));
    env.sb.add_window(a, 1, 1'b0, resp);
    env.cov.sample_err(kind == 2 ? 3 : 4, resp);
    vtm_tb_report::info($sformatf(
                        {
                          "read error (%s) resp %0d at 0x%010h, job %0d of ring 0, ",
                          "group %0d vector %0d: %s"
                        },
                        kind == 0 ? "y in a TILE_Y tile" : kind == 1 ?
                            "y in a group's last TILE_Y tile" : "H of a multi-tile group",
                        resp,
                        a,
                        pos,
                        grp,
                        vec,
                        j.sprint()
                        ));
    env.seq.submit(0, jobs);
    if (two) begin
      for (int n = 0; n < 3; n++) other.push_back(mk(rng.range(5, 20), rng.range(20, 80)));
      env.seq.submit(1, other);
    end
    finish_rings(two ? 8'h03 : 8'h01);
    env.recmon.check_drained("after the read error, rings idle");
    env.sb.clear_windows();
    env.regs.ring_enable(0);
    finish_rings(8'h01);
    env.recmon.check_drained("after the restart, rings idle");
  endtask

  virtual task body();
    if (!need_replay()) return;
    rng = new(64'(cfg.seed) * 64'd421 + 64'd13);
    env.regs.set_irq_enable(4'b0011);
    scenario(0, AXI_RESP_SLVERR, 1);
    scenario(0, AXI_RESP_DECERR, 0);
    scenario(1, AXI_RESP_SLVERR, 2);
    scenario(1, AXI_RESP_DECERR, 1);
    scenario(2, AXI_RESP_SLVERR, 0);
    scenario(2, AXI_RESP_DECERR, 1);
    min_jobs = n_jobs;
    vtm_tb_report::info($sformatf("%0d jobs; %s", n_jobs, env.recmon.figures()));
    vtm_tb_report::check(env.recmon.n_free_kill > 0,
                         "no record entry was freed with a failed job's context");
  endtask
endclass
