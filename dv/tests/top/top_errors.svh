// top_errors: each error of the chapter "Descriptors and rings" on a ring of three jobs, with
// status words, CONS, STATE, ERR_CODE, ERR_ADDR, DONE_COUNT and the error interrupt checked
// against the model after the halt, and again after the cause is removed and the ring is
// re-enabled (the jobs after the failing one then complete):
//   descriptor read error (SLVERR, DECERR), H read error, y read error, LLR write error
//   (SLVERR, DECERR), status write error, and each of the nine validation rules (bad
//   descriptor; G = 0 and G above 4096 under the G rule).
// A second ring runs clean jobs at the same time and must not be affected.
class top_errors extends vtm_test_base;
  vtm_rng rng;

  function new(vtm_env env_i);
    super.new("top_errors", env_i);
    min_jobs = 40;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 4_000_000;
  endfunction

  function vtm_job err_job(int unsigned count = 12);
    vtm_job j;
    j = env.seq.new_job();
    j.want_count = count;
    j.want_g = 2;
    j.want_h_mode = 0;
    j.want_flags = 3;
    env.seq.rand_job(j);
    env.seq.place(j);
    return j;
  endfunction

  // Three jobs on ring 0 (the error in the one at position 'pos'), clean jobs on ring 1.
  // kind: 1 descriptor read, 3 H read, 4 y read, 5 LLR write, 6 status write.
  task scenario(int unsigned kind, bit [1:0] resp, int unsigned pos);
    vtm_job jobs[$];
    vtm_job other[$];
    vtm_job j;
    vtm_addr_t a;
    int unsigned vec;
    bit two;
    two = cfg.num_rings > 1;
    new_ring(0, 4);
    if (two) new_ring(1, 4);
    for (int n = 0; n < 3; n++) jobs.push_back(err_job());
    j   = jobs[pos];
    vec = rng.range(1, j.count - 2);
    case (kind)
      1: a = env.regs.desc_addr(0, pos);
      3: a = j.h_base + vtm_addr_t'((vec / j.g) * j.h_stride + 4 * rng.range(0, j.nr * j.nt - 1));
      4: a = j.y_base + vtm_addr_t'(vec * j.y_stride + 4 * rng.range(0, j.nr - 1));
      5: a = j.llr_base + vtm_addr_t'(vec * j.nt * j.m() + rng.range(0, j.nt * j.m() - 1));
      default: a = env.regs.desc_addr(0, pos) + 4 * DW_STATUS;
    endcase
    env.sb.add_window(a, (kind == 6) ? 4 : 1, kind >= 5, resp);
    env.cov.sample_err(kind, resp);
    vtm_tb_report::info(
        $sformatf("error kind %0d resp %0d at 0x%010h in job %0d of ring 0", kind, resp, a, pos));
    env.seq.submit(0, jobs);
    if (two) begin
      for (int n = 0; n < 2; n++) other.push_back(env.seq.make());
      env.seq.submit(1, other);
    end
    finish_rings(two ? 8'h03 : 8'h01);
    // Remove the cause and restart: the remaining jobs complete.
    env.sb.clear_windows();
    env.regs.ring_enable(0);
    finish_rings(8'h01);
  endtask

  // Bad descriptor: job 'pos' of three breaks validation rule 'rule'; then it is repaired.
  task bad_desc(int unsigned rule, int unsigned variant, int unsigned pos);
    vtm_job jobs[$];
    new_ring(0, 4);
    for (int n = 0; n < 3; n++) jobs.push_back(err_job(6));
    if (!jobs[pos].break_rule(rule, variant, cfg.k_max, cfg.mod_max)) begin
      vtm_tb_report::info($sformatf("rule %0d cannot fail in this configuration", rule));
      return;
    end
    env.cov.sample_bad(rule);
    env.cov.sample_err(2, 2);
    env.seq.submit(0, jobs);
    finish_rings(8'h01);
    jobs[pos].clear_overrides();
    env.regs.write_desc(0, pos, jobs[pos]);
    env.regs.ring_enable(0);
    finish_rings(8'h01);
  endtask

  virtual task body();
    rng = new(64'(cfg.seed) * 64'd613 + 64'd9);
    env.regs.set_irq_enable(4'b0011);
    scenario(1, AXI_RESP_SLVERR, 1);
    scenario(1, AXI_RESP_DECERR, 0);
    scenario(3, AXI_RESP_DECERR, 1);
    scenario(3, AXI_RESP_SLVERR, 2);
    scenario(4, AXI_RESP_SLVERR, 1);
    scenario(4, AXI_RESP_DECERR, 0);
    scenario(5, AXI_RESP_SLVERR, 1);
    scenario(5, AXI_RESP_DECERR, 2);
    scenario(6, AXI_RESP_SLVERR, 0);
    scenario(6, AXI_RESP_DECERR, 1);
    for (int unsigned rule = 1; rule <= 9; rule++) bad_desc(rule, rule, rule % 3);
    for (int unsigned rule = 1; rule <= 9; rule++) bad_desc(rule, rule + 1, (rule + 1) % 3);
  endtask
endclass
