// top_cg_compare: coarse clock gating changes no result and no cycle (architecture, "Next
// release"; register chapter, CTRL.CG_DIS), on every configuration. The make target runs this
// test twice on the same build and seed: once with gating on (CTRL.CG_DIS 0, the reset value)
// and once with +CG_OFF (CTRL.CG_DIS written to 1 before the first job). Each run: the
// performance counters run; a random mix of jobs (NT, NR, constellation, K, G, count, flags and
// layout random within the configuration; every ring; rounds separated by idle gaps of random
// length so that the gates close and open again) against the default back-pressure of the
// memory model; every job compared with the model. Each run prints a signature: a hash of every
// AXI handshake of the run with its core cycle (address, length and ID of AR and AW, data,
// strobes and last of W, ID, data and response of R and B), a hash of every byte the block
// wrote (address and value, in address order), the interrupt outputs' rises with their cycles,
// and the core cycle at the end. The make target fails unless both runs pass and print the same
// signature. Each run also reads the GATED counters of every engine and lane: with gating on
// each counted at least one cycle (the gate did close), with CG_DIS 1 each reads 0. The bound
// checker vtm_top_cg_chk checks in both runs that no gated unit is offered or holds work.
class top_cg_compare extends vtm_test_base;
  localparam longint unsigned Fnv = 64'h0000_0100_0000_01B3;
  bit cg_off;
  longint unsigned h_axi;
  longint unsigned n_hs;

  function new(vtm_env env_i);
    super.new("top_cg_compare", env_i);
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 4_000_000;
    cg_off = $test$plusargs("CG_OFF");
  endfunction

  function void mix(longint unsigned v);
    h_axi = (h_axi ^ v) * Fnv;
  endfunction

  task axi_hash();
    bit done_q;
    bit err_q;
    bit [127:0] wd;
    bit [127:0] rd;
    bit [15:0] ws;
    h_axi  = 64'hCBF2_9CE4_8422_2325;
    n_hs   = 0;
    done_q = 1'b0;
    err_q  = 1'b0;
    forever begin
      @(negedge env.ctl.clk_i);
      if (env.axi_vif.arvalid && env.axi_vif.arready) begin
        mix(env.ctl.cycle);
        mix({8'h1, 8'(env.axi_vif.arid), env.axi_vif.arlen, 40'(env.axi_vif.araddr)});
        n_hs++;
      end
      if (env.axi_vif.awvalid && env.axi_vif.awready) begin
        mix(env.ctl.cycle);
        mix({8'h2, 8'(env.axi_vif.awid), env.axi_vif.awlen, 40'(env.axi_vif.awaddr)});
        n_hs++;
      end
      if (env.axi_vif.wvalid && env.axi_vif.wready) begin
        mix(env.ctl.cycle);
        // Strobed bytes only: an unstrobed byte carries no data.
        wd = 128'(env.axi_vif.wdata);
        ws = 16'(env.axi_vif.wstrb);
        for (int b = 0; b < 16; b++) if (!ws[b]) wd[8*b+:8] = 8'h00;
        mix({3'h3, env.axi_vif.wlast, 44'(0), ws});
        for (int i = 0; i < int'(cfg.axi_dw) / 64; i++) mix(wd[64*i+:64]);
        n_hs++;
      end
      if (env.axi_vif.rvalid && env.axi_vif.rready) begin
        mix(env.ctl.cycle);
        mix({8'h4, 8'(env.axi_vif.rid), 6'(0), env.axi_vif.rresp, env.axi_vif.rlast});
        rd = 128'(env.axi_vif.rdata);
        for (int i = 0; i < int'(cfg.axi_dw) / 64; i++) mix(rd[64*i+:64]);
        n_hs++;
      end
      if (env.axi_vif.bvalid && env.axi_vif.bready) begin
        mix(env.ctl.cycle);
        mix({8'h5, 8'(env.axi_vif.bid), 6'(0), env.axi_vif.bresp});
        n_hs++;
      end
      if (env.irqmon.done_q != done_q || env.irqmon.err_q != err_q) begin
        mix(env.ctl.cycle);
        mix({8'h6, 6'(0), env.irqmon.err_q, env.irqmon.done_q});
      end
      done_q = env.irqmon.done_q;
      err_q  = env.irqmon.err_q;
    end
  endtask

  function longint unsigned mem_hash();
    longint unsigned h;
    vtm_addr_t a;
    h = 64'hCBF2_9CE4_8422_2325;
    if (env.mem.written.first(a)) begin
      do begin
        h = (h ^ longint'(a)) * Fnv;
        h = (h ^ longint'(env.mem.read8(a))) * Fnv;
      end while (env.mem.written.next(
          a
      ));
    end
    return h;
  endfunction

  task check_gated();
    bit [31:0] v;
    int unsigned idx;
    for (int unsigned e = 0; e < cfg.num_qr; e++) begin
      idx = CNT_ENGINE_BASE + CNT_ENGINE_STRIDE * e + CNT_E_GATED;
      env.regs.rd(REG_CNT0 + 12'(4 * idx), v);
      vtm_tb_report::info($sformatf("cg: engine %0d GATED %0d cycles", e, v));
      if (cg_off)
        vtm_tb_report::check(v == 0, $sformatf("cg: engine %0d GATED %0d with CG_DIS 1", e, v));
      else vtm_tb_report::check(v > 0, $sformatf("cg: engine %0d never gated", e));
    end
    for (int unsigned l = 0; l < cfg.num_lanes; l++) begin
      idx = CNT_LANE_BASE + CNT_LANE_STRIDE * l + CNT_L_GATED;
      env.regs.rd(REG_CNT0 + 12'(4 * idx), v);
      vtm_tb_report::info($sformatf("cg: lane %0d GATED %0d cycles", l, v));
      if (cg_off)
        vtm_tb_report::check(v == 0, $sformatf("cg: lane %0d GATED %0d with CG_DIS 1", l, v));
      else vtm_tb_report::check(v > 0, $sformatf("cg: lane %0d never gated", l));
    end
  endtask

  virtual task body();
    vtm_job jobs[$];
    vtm_job j;
    vtm_rng rng;
    bit [RINGS_LIMIT-1:0] mask;
    int unsigned n;
    int unsigned njobs;
    int unsigned rounds;
    rng = new(64'(cfg.seed) * 64'd7919 + 64'd11);
    fork
      axi_hash();
    join_none
    vtm_tb_report::info($sformatf("cg: clock gating %s", cg_off ? "off (CTRL.CG_DIS 1)" : "on"));
    if (cg_off) env.regs.wr(REG_CTRL, 32'h1 << REG_CTRL_CG_DIS_BIT);
    env.regs.wr(REG_CNT_CTRL, 32'h1);
    env.regs.set_irq_enable(4'b0011);
    for (int r = 0; r < int'(cfg.num_rings); r++) new_ring(r, rng.range(2, 5), rng.range(0, 3));
    njobs  = 0;
    rounds = cfg.testchip ? 8 : 6;
    for (int unsigned round = 0; round < rounds; round++) begin
      mask = '0;
      for (int r = 0; r < int'(cfg.num_rings); r++) begin
        if (rng.pct(30)) continue;
        jobs.delete();
        n = rng.range(1, env.regs.ring_size[r] - 1);
        for (int unsigned i = 0; i < n; i++) begin
          j = env.seq.new_job();
          j.want_count = rng.range(1, 40);
          env.seq.rand_job(j);
          env.seq.place(j);
          jobs.push_back(j);
          njobs++;
        end
        env.seq.submit(r, jobs);
        mask[r] = 1'b1;
      end
      finish_rings(mask, round % 2 == 0, 1_000_000);
      repeat (rng.range(20, 600)) @(env.ctl.cb);
    end
    min_jobs = njobs;
    check_gated();
    repeat (100) @(env.ctl.cb);
    $display("cg signature: axi %016h (%0d handshakes) memory %016h (%0d bytes) cycle %0d", h_axi,
             n_hs, mem_hash(), env.mem.written.num(), env.ctl.cycle);
    vtm_tb_report::info($sformatf("cg: %0d jobs in %0d rounds", njobs, rounds));
  endtask
endclass
