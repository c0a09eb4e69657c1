// top_e2e_4x4_qam64: the 4 x 4 64-QAM K = 10 job end to end through one ring: descriptors in
// memory, doorbell, H and y reads, LLR writes, status write-back, CONS, DONE_COUNT and the
// done interrupt, all against the model. G = 4 (each group one tile: the rotation replay is not
// built). Three jobs in one doorbell, 96 vectors in all, at 24 dB, LLR scale 8.0; the
// test-chip configuration runs K = 4, its K_MAX. The signs of the non-zero LLRs must match the
// transmitted bits for more than 90 % of the bits.
class top_e2e_4x4_qam64 extends vtm_test_base;
  function new(vtm_env env_i);
    super.new("top_e2e_4x4_qam64", env_i);
    min_jobs = 3;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 400_000;
  endfunction

  virtual task body();
    vtm_job jobs[$];
    vtm_job j;
    int unsigned counts[3] = '{64, 16, 16};
    env.regs.set_irq_enable(4'b0011);
    new_ring(0, 8);
    foreach (counts[i]) begin
      j = env.seq.new_job();
      j.want_nt = 4;
      j.want_nr = 4;
      j.want_modu = MOD_QAM64;
      j.want_k = (cfg.k_max >= 10) ? 10 : cfg.k_max;
      j.want_g = 4;
      j.want_count = counts[i];
      j.want_compact = 1;
      j.want_snr = 24;
      j.want_flags = 3;
      env.seq.rand_job(j);
      j.scale = 16'h0800;
      j.clip  = 7'd127;
      env.seq.place(j);
      vtm_tb_report::info($sformatf("job %0d: %s", i, j.sprint()));
      jobs.push_back(j);
    end
    env.seq.submit(0, jobs);
    finish_rings(8'h01);
    // The LLR signs against the transmitted bits: an independent check of the bit order and
    // mapping of the chapter "Memory formats" (4 x 4 Rayleigh at 24 dB: a few percent).
    vtm_tb_report::check(env.sb.ber_bits > 1000 && env.sb.ber_errs * 10 < env.sb.ber_bits,
                         $sformatf(
                         "hard decisions: %0d of %0d bits wrong, expected below 10 %%",
                         env.sb.ber_errs,
                         env.sb.ber_bits
                         ));
  endtask
endclass
