// vtm_job_seq: makes jobs (constrained-random descriptor scalars, payload in post_randomize),
// places their inputs and LLR areas in memory, and submits them to a ring through the register
// driver. Placement options: H and y at a random 4-byte offset within a bus beat and LLR areas
// at any byte offset (unaligned), regions across a 4 KB boundary (cross4k).
class vtm_job_seq;
  vtm_tb_cfg cfg;
  vtm_scoreboard sb;
  vtm_reg_driver regs;
  vtm_mem_alloc alloc;
  vtm_coverage cov;
  vtm_rng rng;
  int unsigned n_made;

  function new(vtm_tb_cfg cfg_i, vtm_scoreboard sb_i, vtm_reg_driver regs_i, vtm_mem_alloc alloc_i,
               vtm_coverage cov_i);
    cfg = cfg_i;
    sb = sb_i;
    regs = regs_i;
    alloc = alloc_i;
    cov = cov_i;
    rng = new(64'(cfg.seed) * 64'd7919 + 64'd17);
  endfunction

  // A job with the configuration's limits; the caller sets its requests, then calls rand_job.
  function vtm_job new_job();
    vtm_job j;
    n_made++;
    j = new(64'(cfg.seed) * 64'd1_000_003 + 64'(n_made));
    j.k_max_c = cfg.k_max;
    j.mod_max_c = cfg.mod_max;
    j.label = $sformatf("job%0d", n_made);
    return j;
  endfunction

  function void rand_job(vtm_job j);
    j.srandom(int'(j.seed));
    if (!j.randomize()) vtm_tb_report::error($sformatf("%s: randomize() failed", j.label));
  endfunction

  // Inputs into memory (testbench and model) and the LLR area reserved.
  function void place(vtm_job j, bit unaligned = 0, bit cross4k = 0);
    int unsigned bb;
    int unsigned h_off;
    int unsigned y_off;
    int unsigned l_off;
    bb = cfg.beat_bytes();
    h_off = unaligned ? 4 * rng.range(1, bb / 4 - 1) : 0;
    y_off = unaligned ? 4 * rng.range(1, bb / 4 - 1) : 0;
    l_off = unaligned ? rng.range(1, bb - 1) : 0;
    place_at(j, h_off, y_off, l_off, cross4k);
  endfunction

  // The same at chosen offsets within a bus beat: H and y at h_off and y_off bytes (multiples
  // of 4, below the beat), the LLR area at l_off bytes.
  function void place_at(vtm_job j, int unsigned h_off, int unsigned y_off, int unsigned l_off,
                         bit cross4k = 0);
    int unsigned bb;
    bit x4k;
    bb = cfg.beat_bytes();
    if (h_off % 4 != 0 || y_off % 4 != 0 || h_off >= bb || y_off >= bb || l_off >= bb)
      vtm_tb_report::error($sformatf(
                           "%s: offsets H %0d, y %0d, LLR %0d in a beat of %0d bytes (test error)",
                           j.label,
                           h_off,
                           y_off,
                           l_off,
                           bb
                           ));
    x4k = cross4k;
    j.h_base = alloc.alloc_in(j.h_span(), bb, h_off, cross4k && rng.pct(50));
    j.y_base = alloc.alloc_in(j.y_span(), bb, y_off, cross4k);
    j.llr_base = alloc.alloc_out(j.llr_bytes(), bb, l_off, cross4k);
    foreach (j.h_img[i]) sb.mem_write32(j.h_base + vtm_addr_t'(4 * i), j.h_img[i]);
    foreach (j.y_img[i]) sb.mem_write32(j.y_base + vtm_addr_t'(4 * i), j.y_img[i]);
    cov.sample_job(j, bb, x4k);
    vtm_tb_report::debug($sformatf("%s: %s", j.label, j.sprint()));
  endfunction

  // A random legal job, placed.
  function vtm_job make(bit unaligned = 0, bit cross4k = 0);
    vtm_job j;
    j = new_job();
    rand_job(j);
    place(j, unaligned, cross4k);
    return j;
  endfunction

  task submit(int r, vtm_job jobs[$]);
    regs.submit(r, jobs);
  endtask
endclass
