// top_bw_base: common frame of the bandwidth-regulation tests (register chapter, ring registers
// BW_RATE, BW_BURST, BW_LEVEL and "Bandwidth regulation"). It counts, per ring, the AXI data
// beats of every burst at its address handshake (AxLEN + 1), attributing a burst to the ring
// whose memory it addresses: the ring's descriptor area (descriptor reads and status writes)
// and the H, y and LLR areas of the ring's jobs registered with add_job. Tile commands are
// counted per ring at the job manager's tile-command port (bound probe vtm_top_probe). Nothing
// here reads the design's token level or counters: the figures come from the bus and the test's
// own record of where each ring's data lies.
class top_bw_base extends vtm_test_base;
  typedef struct {
    vtm_addr_t lo;
    vtm_addr_t hi;
  } range_t;

  range_t area[RINGS_LIMIT][$];  // memory of each ring
  longint unsigned beats[RINGS_LIMIT];  // beats since the start, per ring
  longint unsigned tiles[RINGS_LIMIT];  // tile commands since the start, per ring
  longint unsigned stray_beats;  // beats of bursts that fall in no ring's memory
  // Turns: runs of consecutive tile commands of one ring, and the runs shorter than the ring's
  // WEIGHT (a turn the ring left early), per ring since the start.
  longint unsigned runs[RINGS_LIMIT];
  longint unsigned short_runs[RINGS_LIMIT];
  int run_ring;
  int unsigned run_len;
  bit mon_on;
  vtm_dbg_regs dbg;  // debug register access (trace read-out)

  function new(string name_i, vtm_env env_i);
    super.new(name_i, env_i);
    dbg = new(env_i.regs, env_i.cfg);
  endfunction

  // Rate in BW_RATE units (Q1.16 beats per cycle) for a share of the bus in tenths of a percent.
  function int unsigned rate_permille(int unsigned pm);
    return (pm * 65536 + 500) / 1000;
  endfunction

  function void add_area(int r, vtm_addr_t lo, longint unsigned nbytes);
    range_t a;
    a.lo = lo;
    a.hi = lo + vtm_addr_t'(nbytes);
    area[r].push_back(a);
  endfunction

  function void add_job(int r, vtm_job j);
    add_area(r, j.h_base, j.h_span());
    add_area(r, j.y_base, j.y_span());
    add_area(r, j.llr_base, j.llr_bytes());
  endfunction

  // A ring of size descriptors in fresh memory, its descriptor area registered.
  task bw_ring(int r, int unsigned size, int unsigned weight);
    new_ring(r, size, weight);
    add_area(r, env.regs.ring_base[r], 64 * size);
  endtask

  function int ring_of(vtm_addr_t a);
    for (int r = 0; r < int'(cfg.num_rings); r++)
    foreach (area[r][i]) if (a >= area[r][i].lo && a < area[r][i].hi) return r;
    return -1;
  endfunction

  task bus_monitor();
    int r;
    bit [QR_LIMIT-1:0] hs;
    forever begin
      @(negedge env.ctl.clk_i);
      if (!mon_on) continue;
      if (env.axi_vif.arvalid && env.axi_vif.arready) begin
        r = ring_of(env.axi_vif.araddr);
        if (r < 0) stray_beats += env.axi_vif.arlen + 1;
        else beats[r] += env.axi_vif.arlen + 1;
      end
      if (env.axi_vif.awvalid && env.axi_vif.awready) begin
        r = ring_of(env.axi_vif.awaddr);
        if (r < 0) stray_beats += env.axi_vif.awlen + 1;
        else beats[r] += env.axi_vif.awlen + 1;
      end
      hs = vtm_probe_pkg::top_vif.jm_tb_cmd_valid & vtm_probe_pkg::top_vif.jm_tb_cmd_ready;
      if (hs != '0) begin
        r = int'(vtm_probe_pkg::top_vif.jm_tb_cmd.hdr.ring);
        tiles[r]++;
        if (r != run_ring) begin
          if (run_ring >= 0) end_run();
          run_ring = r;
          run_len  = 0;
        end
        run_len++;
      end
    end
  endtask

  function void end_run();
    int unsigned w;
    w = env.regs.ring_weight[run_ring];
    runs[run_ring]++;
    if (run_len < ((w == 0) ? 1 : w)) short_runs[run_ring]++;
  endfunction

  task start_monitor();
    foreach (beats[r]) begin
      beats[r] = 0;
      tiles[r] = 0;
      runs[r] = 0;
      short_runs[r] = 0;
    end
    run_ring = -1;
    run_len = 0;
    stray_beats = 0;
    mon_on = 1'b1;
    fork
      bus_monitor();
    join_none
  endtask

  // BW_BURST then BW_RATE of ring r (the order of the driver's programming sequence).
  task bw_set(int r, bit en, int unsigned rate, int unsigned burst);
    env.regs.wr(env.regs.rreg(r, RR_BW_BURST), 32'(burst));
    env.regs.wr(env.regs.rreg(r, RR_BW_RATE), {en, 14'b0, 17'(rate)});
  endtask

  // A job of 2 x 2 QPSK, K = 2, compact layout, count vectors, G subcarriers per H, status
  // write-back and interrupt on done; placed and registered as ring r's memory.
  function vtm_job bw_job(int r, int unsigned count, int unsigned g);
    vtm_job j;
    j = env.seq.new_job();
    j.want_nt = 2;
    j.want_nr = 2;
    j.want_modu = 0;
    j.want_k = 2;
    j.want_g = g;
    j.want_count = count;
    j.want_compact = 1'b1;
    j.want_flags = 3;
    env.seq.rand_job(j);
    env.seq.place(j);
    add_job(r, j);
    return j;
  endfunction

  task wait_cycles(longint unsigned n);
    longint unsigned t0;
    t0 = env.ctl.cycle;
    while (env.ctl.cycle - t0 < n) @(env.ctl.cb);
  endtask
endclass
