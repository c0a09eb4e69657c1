// rddma_test: one read DMA test: its knobs by name, the components, reset, the cycle loop, the
// drain and the verdict.
// Tests (suffix _dw64 for the AXI_DW 64, NUM_QR 1 build; none for AXI_DW 128, NUM_QR 2):
//   tb_rddma_random  random descriptor and tile fetches, random ARREADY, latency, interleaving
//                    and reordering; every beat checked, outputs within 2 cycles of their R beat
//   tb_rddma_axi     many short fetches near 4 KB boundaries, long latency: the AXI rules, the
//                    split, 16 bursts in flight (required), AXI_ATTR changing often
//   tb_rddma_err     SLVERR and DECERR on single beats and on 512-byte regions, EXOKAY on good
//                    beats: err flags, one error pulse per failing tile burst, none for
//                    descriptors
//   tb_rddma_bp      descriptor back-pressure (random ready and long stalls): nothing dropped,
//                    order kept, RREADY low while the descriptor output is held
//   tb_rddma_reset   the random mix with resets under traffic (1 to 4 cycles, asserted and
//                    released between edges): outputs low in reset, nothing from before a
//                    reset delivered after it, normal operation after each
class rddma_test;
  virtual tb_rddma_if vif;
  rddma_cfg cfg;
  rddma_mem mem;
  rddma_ref rf;
  rddma_slave slv;
  rddma_driver drv;
  rddma_sb sb;
  string base;
  rddma_rng rng;

  function new(virtual tb_rddma_if vif, string name, int unsigned seed, int unsigned dw,
               int unsigned num_qr);
    this.vif = vif;
    cfg = new(name, seed, dw, num_qr);
    rng = new(64'(seed) * 64'd7 + 64'd11);
    base = name;
    if (name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == "_dw64") begin
      base = name.substr(0, name.len() - 6);
    end
  endfunction

  // Knobs of the named test; 0 for an unknown name.
  function bit configure();
    case (base)
      "tb_rddma_random": begin
        cfg.n_cmds = 5000;
      end
      "tb_rddma_axi": begin
        cfg.n_cmds = 10000;
        cfg.desc_pct = 20;
        cfg.cmd_idle_pct = 5;
        cfg.w_shape = 50;
        cfg.w_small = 40;
        cfg.w_medium = 5;
        cfg.w_large = 3;
        cfg.w_max = 2;
        cfg.w_any = 20;
        cfg.w_page = 60;
        cfg.w_top = 5;
        cfg.w_aligned = 15;
        cfg.arready_lo = 50;
        cfg.arready_hi = 100;
        cfg.rvalid_lo = 60;
        cfg.lat_min = 60;
        cfg.lat_max = 140;
        cfg.attr_change_pm = 40;
        cfg.need_full_ids = 1;
      end
      "tb_rddma_err": begin
        cfg.n_cmds = 6000;
        cfg.desc_pct = 35;
        cfg.err_beat_pm = 30;
        cfg.err_region_pm = 80;
        cfg.exokay_pm = 50;
        cfg.need_errors = 1;
      end
      "tb_rddma_bp": begin
        cfg.n_cmds = 6000;
        cfg.desc_pct = 60;
        cfg.desc_ready_lo = 10;
        cfg.desc_ready_hi = 100;
        cfg.desc_stall_pm = 15;
        cfg.desc_stall_min = 10;
        cfg.desc_stall_max = 200;
        cfg.check_latency = 0;
        cfg.need_bp = 1;
      end
      "tb_rddma_reset": begin
        cfg.n_cmds = 4000;
        cfg.reset_pm = 1;
        cfg.need_resets = 10;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  task run();
    longint unsigned now;
    longint unsigned idle_since;
    int unsigned rst_left;
    if (!configure()) begin
      $display("%s: unknown test", cfg.name);
      $display("TEST FAILED");
      $fatal(1, "unknown test");
    end
    mem = new(cfg.seed, cfg.bb);
    mem.err_beat_pm = cfg.err_beat_pm;
    mem.err_region_pm = cfg.err_region_pm;
    mem.exokay_pm = cfg.exokay_pm;
    rf = new(cfg, mem);
    slv = new(vif, cfg, mem);
    drv = new(vif, cfg);
    sb = new(vif, cfg, rf, mem);
    $display("%s: AXI_DW=%0d NUM_QR=%0d seed %0d", cfg.name, cfg.dw, cfg.num_qr, cfg.seed);
    // Reset: the unit starts from its random initial state, inputs random or low
    vif.rst_n = 1'b0;
    vif.arcache_reg <= 4'h3;
    vif.arprot_reg  <= 3'h2;
    now = 0;
    repeat (6) begin
      @(posedge vif.clk);
      now++;
      slv.step(now);
      drv.step(now);
    end
    set_reset(1'b1);
    idle_since = 0;
    rst_left   = 0;
    forever begin
      @(posedge vif.clk);
      now++;
      sb.step(now);
      slv.step(now);
      drv.step(now);
      // Resets under traffic, asserted and released between clock edges
      if (rst_left > 0) begin
        rst_left--;
        if (rst_left == 0) set_reset(1'b1);
      end else if (cfg.reset_pm != 0 && rng.permille(cfg.reset_pm)) begin
        rst_left = rng.range(cfg.reset_min, cfg.reset_max);
        set_reset(1'b0);
      end
      if (drv.done() && sb.idle()) begin
        if (idle_since == 0) idle_since = now;
        if (now - idle_since >= 100) break;
      end else begin
        idle_since = 0;
      end
    end
    sb.finish(now);
    $display("%s: %0d cycles, %0d commands (%0d desc, %0d tile; %0d unaligned starts, %0d ends,",
             cfg.name, now, sb.n_cmd_acc, sb.n_desc, sb.n_tile, sb.n_unal_start, sb.n_unal_end);
    $display("  %0d wrap at 2^40), %0d bursts (%0d cut at 4 KB, %0d at 16 beats), %0d R beats,",
             sb.n_wrap, sb.n_ar, sb.n_page_cut, sb.n_len_cut, sb.n_beats);
    $display("  %0d tile and %0d desc beats out, max %0d in flight, %0d ID switches mid-burst,",
             sb.n_tile_out, sb.n_desc_out, sb.max_outstanding, slv.n_switch);
    $display("  %0d bursts started before an older one ended, %0d tile / %0d desc error beats,",
             slv.n_reorder, sb.n_tile_err_beats, sb.n_desc_err_beats);
    $display("  %0d error pulses, %0d good tile bursts, %0d EXOKAY, %0d desc hold cycles,",
             sb.n_err_out, sb.n_ok_tile_bursts, sb.n_exokay, sb.n_desc_hold);
    $display("  %0d RREADY-low cycles under desc hold, %0d AXI_ATTR values, %0d resets,",
             sb.n_r_bp, sb.n_attr_change, sb.n_resets);
    $display("  %0d commands with the command-to-ARVALID latency checked", sb.n_lat_cmds);
    // The test must have exercised what it is for
    need(sb.n_cmd_acc == cfg.n_cmds, "not every command was accepted");
    need(sb.n_desc > 0 && sb.n_tile > 0, "both destinations");
    need(sb.n_unal_start > 0 && sb.n_unal_end > 0, "unaligned starts and ends");
    need(sb.n_page_cut > 0 && sb.n_len_cut > 0, "bursts cut at 4 KB and at 16 beats");
    need(!cfg.interleave || slv.n_switch > 0, "interleaved R beats");
    need(!cfg.reorder || slv.n_reorder > 0, "reordered bursts");
    need(sb.n_attr_change > 1, "AXI_ATTR changes");
    need(sb.n_lat_cmds >= 20, "commands accepted with the AR channel idle");
    need(base != "tb_rddma_random" || sb.n_wrap > 0, "a fetch wrapping at 2^40");
    need(!cfg.need_full_ids || sb.max_outstanding == AXI_RD_IDS, "16 bursts in flight");
    need(
        !cfg.need_errors || (sb.n_err_out > 0 && sb.n_tile_err_beats > 0 &&
                              sb.n_desc_err_beats > 0 && sb.n_ok_tile_bursts > 0 &&
                              sb.n_exokay > 0),
        "error and good beats of both destinations");
    need(sb.n_resets >= cfg.need_resets, "resets under traffic");
    need(!cfg.need_bp || (sb.n_desc_hold > 200 && sb.n_r_bp > 0),
         "descriptor back-pressure reaching RREADY");
    if (sb.errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%s: %0d errors", cfg.name, sb.errors);
      $display("TEST FAILED");
      $fatal(1, "%s failed", cfg.name);
    end
  endtask

  // rst_n to v, half a clock phase after this edge.
  task set_reset(bit v);
    fork
      begin
        #500ps;
        vif.rst_n = v;
      end
    join_none
  endtask

  function void need(bit ok, string what);
    if (!ok) sb.error(0, $sformatf("the test did not exercise: %s", what));
  endfunction
endclass
