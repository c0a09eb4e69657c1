// top_dbg_capture: capture of random vectors of random jobs against the model. For each of a
// number of random jobs (random sizes, K, G, ring, capture flag set) the test arms the capture
// with the job's ring, tag and a random vector index, submits the job and, once it completed,
// reads CAP_STATUS (DONE, not KILLED, a lane of the configuration), CAP_PARAMS (the job's
// sizes), CAP_COUNTS, CAP_R (upper triangle, 0 below the diagonal), CAP_Z, CAP_LLR (0 at and
// above NT * m) and CAP_SURV (PED and symbols of each entry of the final survivor list, 0 at and
// above K_MAX rows the map has) against vtm_model_qr / vtm_model_detect of that vector (the
// model's per-vector detail). Between captures: a job without flag 2 whose ring, tag and vector
// match leaves the capture ARMED; DISARM clears ARMED and keeps DONE data; a survivor entry at
// or above K_MAX answers PSLVERR.
class top_dbg_capture extends top_dbg_base;
  int unsigned n_cap;

  function new(vtm_env env_i);
    super.new("top_dbg_capture", env_i);
    min_jobs = 12;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 4_000_000;
  endfunction

  function bit [31:0] cplx(int re, int im);
    return {16'(im), 16'(re)};
  endfunction

  // Read the captured vector and compare with model job 'mj', vector 'vec'.
  task check_capture(vtm_job j, int mj, int unsigned vec);
    int r[32];
    int z[8];
    int surv[144];
    int c[2];
    int llr[32];
    bit [31:0] v;
    bit [31:0] e;
    int unsigned m;
    int unsigned nb;
    int unsigned lev;
    int unsigned nbad;
    nbad = 0;
    if (vtm_sys_vec_detail(mj, int'(vec), r, z, surv, c) != 0) begin
      vtm_tb_report::error($sformatf("model: no detail for job %0d vector %0d", mj, vec));
      return;
    end
    void'(vtm_sys_vec_llr(mj, int'(vec), llr));
    m = j.m();
    env.regs.rd(REG_CAP_STATUS, v);
    vtm_tb_report::check(
        v[CAP_STATUS_DONE_BIT] && !v[CAP_STATUS_ARMED_BIT] &&
                         !v[CAP_STATUS_PENDING_BIT] && !v[CAP_STATUS_KILLED_BIT] &&
                         int'(v[5:4]) < int'(cfg.num_lanes) && v[31:6] == 0,
        $sformatf("capture %0d: CAP_STATUS 0x%08h after the job completed", n_cap, v));
    e = {11'b0, j.k, 6'b0, j.modu, 1'b0, j.nr, 1'b0, j.nt};
    env.regs.rd_check(REG_CAP_PARAMS, e, "CAP_PARAMS");
    env.regs.rd_check(REG_CAP_COUNTS, {16'b0, 8'(c[1]), 8'(c[0])}, "CAP_COUNTS");
    for (int i = 0; i < 4; i++)
      for (int k = 0; k < 4; k++) begin
        e = (k < i) ? 32'h0 : cplx(r[2*(i*4+k)], r[2*(i*4+k)+1]);
        env.regs.rd(REG_CAP_R0 + APB_AW'(16 * i + 4 * k), v);
        if (v != e) begin
          nbad++;
          vtm_tb_report::error($sformatf(
                               "capture %0d (%s vector %0d): CAP_R %0d %0d 0x%08h, model 0x%08h",
                               n_cap,
                               j.label,
                               vec,
                               i,
                               k,
                               v,
                               e
                               ));
        end
      end
    for (int i = 0; i < 4; i++) begin
      e = cplx(z[2*i], z[2*i+1]);
      env.regs.rd(REG_CAP_Z0 + APB_AW'(4 * i), v);
      if (v != e) begin
        nbad++;
        vtm_tb_report::error($sformatf(
                             "capture %0d (%s vector %0d): CAP_Z %0d 0x%08h, model 0x%08h",
                             n_cap,
                             j.label,
                             vec,
                             i,
                             v,
                             e
                             ));
      end
    end
    nb = j.nt * m;
    for (int w = 0; w < 8; w++) begin
      e = 0;
      for (int b = 0; b < 4; b++) if (4 * w + b < int'(nb)) e[8*b+:8] = 8'(llr[4*w+b]);
      env.regs.rd(REG_CAP_LLR0 + APB_AW'(4 * w), v);
      if (v != e) begin
        nbad++;
        vtm_tb_report::error($sformatf(
                             "capture %0d (%s vector %0d): CAP_LLR %0d 0x%08h, model 0x%08h",
                             n_cap,
                             j.label,
                             vec,
                             w,
                             v,
                             e
                             ));
      end
    end
    for (int s = 0; s < int'(cfg.k_max); s++) begin
      e = {12'b0, 20'(surv[9*s+8])};
      env.regs.rd(REG_CAP_SURV0 + APB_AW'(CAP_SURV_STRIDE * s), v);
      if (v != e) begin
        nbad++;
        vtm_tb_report::error($sformatf(
                             "capture %0d (%s vector %0d): survivor %0d PED 0x%08h, model 0x%08h",
                             n_cap,
                             j.label,
                             vec,
                             s,
                             v,
                             e
                             ));
      end
      for (int wd = 0; wd < 2; wd++) begin
        e = 0;
        for (int q = 0; q < 2; q++) begin
          int unsigned layer;
          layer = 2 * wd + q;
          if (layer < j.nt) begin
            // Real part of layer i is level 2 (NT - 1 - i) + 2, imaginary level 2 (NT - 1 - i) + 1.
            lev = 2 * (j.nt - 1 - layer) + 2;
            e[16*q+:8] = 8'(surv[9*s+int'(lev)-1]);
            e[16*q+8+:8] = 8'(surv[9*s+int'(lev)-2]);
          end
        end
        env.regs.rd(REG_CAP_SURV0 + APB_AW'(CAP_SURV_STRIDE * s + 4 + 4 * wd), v);
        if (v != e) begin
          nbad++;
          vtm_tb_report::error($sformatf(
                               {
                                 "capture %0d (%s vector %0d): survivor %0d SYM%0d 0x%08h, ",
                                 "model 0x%08h"
                               },
                               n_cap,
                               j.label,
                               vec,
                               s,
                               wd,
                               v,
                               e
                               ));
        end
      end
    end
    vtm_tb_report::check(
        nbad == 0, $sformatf(
        "capture %0d (%s %s vector %0d): %0d words differ", n_cap, j.label, j.sprint(), vec, nbad));
    n_cap++;
  endtask

  virtual task body();
    vtm_job jobs[$];
    vtm_job j;
    bit [31:0] v;
    int mj;
    int r;
    int unsigned vec;
    int unsigned nrings;
    nrings = (cfg.num_rings > 3) ? 3 : cfg.num_rings;
    for (int q = 0; q < int'(nrings); q++) new_ring(q, 4);
    env.regs.rd_check(REG_CAP_STATUS, 0, "CAP_STATUS after reset");
    for (int n = 0; n < 12; n++) begin
      r   = int'(drng.range(0, nrings - 1));
      j   = dbg_job(0, 0, -1, 0, 0, drng.range(1, 16), 1);
      vec = drng.range(0, j.count - 1);
      env.regs.wr(REG_CAP_RING, 32'(r));
      env.regs.wr(REG_CAP_TAG, {16'b0, j.tag[15:0]});
      env.regs.wr(REG_CAP_VEC, 32'(vec));
      env.regs.wr(REG_CAP_CTRL, 32'h1);
      env.regs.rd(REG_CAP_STATUS, v);
      vtm_tb_report::check(v[2:0] == 3'b001, $sformatf("CAP_STATUS 0x%08h after ARM", v));
      jobs.delete();
      jobs.push_back(j);
      env.seq.submit(r, jobs);
      mj = vtm_sys_job_num() - 1;
      finish_rings(RINGS_LIMIT'(1 << r), 0);
      check_capture(j, mj, vec);
      if (n % 4 == 3) begin
        // The same ring, tag and index in a job without flag 2: no match.
        j = dbg_job(0, 0, -1, 0, 0, drng.range(1, 16), 0);
        j.tag = {j.tag[31:16], 16'(tag_next - 2)};
        env.regs.wr(REG_CAP_TAG, {16'b0, j.tag[15:0]});
        env.regs.wr(REG_CAP_VEC, 32'h0);
        env.regs.wr(REG_CAP_CTRL, 32'h1);
        jobs.delete();
        jobs.push_back(j);
        env.seq.submit(r, jobs);
        finish_rings(RINGS_LIMIT'(1 << r), 0);
        env.regs.rd(REG_CAP_STATUS, v);
        vtm_tb_report::check(v[2:0] == 3'b001, $sformatf(
                             "CAP_STATUS 0x%08h after a matching job without flag 2", v));
        env.regs.wr(REG_CAP_CTRL, 32'h2);
        env.regs.rd(REG_CAP_STATUS, v);
        vtm_tb_report::check(v[2:0] == 3'b000, $sformatf("CAP_STATUS 0x%08h after DISARM", v));
      end
    end
    if (cfg.k_max < 16) env.regs.rd(REG_CAP_SURV0 + APB_AW'(CAP_SURV_STRIDE * cfg.k_max), v, 1);
    vtm_tb_report::info($sformatf("%0d vectors captured and compared", n_cap));
  endtask
endclass
