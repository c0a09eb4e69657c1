// tilebuf_rd_driver: plays the read DMA for one tile buffer. It keeps the bursts handed over by
// the command driver and, in each cycle with probability rate_permille, sends the next beat of
// one released burst chosen at random (so beats of different bursts, tiles and slots
// interleave, and each burst's beats stay in address order); otherwise rd_tb_valid is low and
// the beat and data carry random values. Records the cycle of each tile's last beat and counts
// the beats sent while bursts of two or more slots were waiting.
class tilebuf_rd_driver;
  virtual tb_tilebuf_if vif;
  tilebuf_burst pool[$];
  int unsigned rate_permille;
  int unsigned n_beats;
  int unsigned n_mixed;  // beats sent while bursts of two or more slots were waiting

  function new(virtual tb_tilebuf_if vif);
    this.vif = vif;
    rate_permille = 1000;
    n_beats = 0;
    n_mixed = 0;
  endfunction

  function void add(tilebuf_burst b);
    pool.push_back(b);
  endfunction

  function logic [AXI_DW_MAX-1:0] rand_data();
    logic [AXI_DW_MAX-1:0] d;
    for (int w = 0; w < AXI_DW_MAX / 32; w++) d[32*w+:32] = $urandom;
    return d;
  endfunction

  task run();
    vif.rd_tb_valid <= 1'b0;
    vif.rd_tb_beat  <= vtm_tb_beat_t'($urandom);
    vif.rd_tb_data  <= rand_data();
    forever begin
      int unsigned ready_idx[$];
      logic [TB_SLOTS_MAX-1:0] slots_seen;
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        pool.delete();
        vif.rd_tb_valid <= 1'b0;
        continue;
      end
      foreach (pool[n]) if (pool[n].release_cyc <= vif.cyc) ready_idx.push_back(n);
      slots_seen = '0;
      foreach (ready_idx[k]) slots_seen[pool[ready_idx[k]].tile.slot] = 1'b1;
      if (ready_idx.size() > 0 && ($urandom % 1000) < rate_permille) begin
        int unsigned  n;
        int unsigned  pick;
        tilebuf_burst b;
        pick = $urandom % ready_idx.size();
        n = ready_idx[pick];
        b = pool[n];
        vif.rd_tb_valid <= 1'b1;
        vif.rd_tb_beat  <= b.beat[b.next];
        vif.rd_tb_data  <= b.data[b.next];
        b.next++;
        n_beats++;
        if (!$onehot0(slots_seen)) n_mixed++;
        b.tile.beats_left--;
        // The beat is presented in the cycle after this edge.
        if (b.tile.beats_left == 0) b.tile.last_beat_cyc = vif.cyc + 1;
        if (b.done()) pool.delete(n);
      end else begin
        vif.rd_tb_valid <= 1'b0;
        vif.rd_tb_beat  <= vtm_tb_beat_t'($urandom);
        vif.rd_tb_data  <= rand_data();
      end
    end
  endtask

  function int unsigned outstanding();
    return pool.size();
  endfunction
endclass
