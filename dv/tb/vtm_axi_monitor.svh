// vtm_axi_monitor: passive observer of the AXI4 port. Rebuilds every burst from the handshakes
// (read bursts by ID, write bursts in AW order), keeps the lists the scoreboard needs to
// attribute failing bursts to jobs, checks AxCACHE and AxPROT against the AXI_ATTR value the
// testbench programmed, and counts beats for the utilisation figures.
// Protocol rules (handshakes, lengths, 4 KB, IDs, WSTRB, WLAST, outstanding limits) are checked
// by the bound checker vtm_top_axi_chk.
class vtm_axi_monitor;
  virtual vtm_axi_if vif;
  vtm_tb_cfg cfg;

  vtm_axi_burst rd_open[AXI_RD_IDS][$];
  vtm_axi_burst rd_err[$];  // completed read bursts with an error beat
  vtm_axi_burst wr_wait_w[$];  // AW seen, W beats not complete, AW order
  vtm_axi_burst wr_wait_b[AXI_WR_IDS][$];
  vtm_axi_burst wr_err[$];  // completed write bursts answered with an error
  bit [127:0] w_pend_data[$];  // W beats ahead of their AW
  bit [15:0] w_pend_strb[$];
  bit w_pend_last[$];
  mailbox #(vtm_axi_burst) wr_done_mb;  // every completed write burst, B order

  bit [3:0] exp_arcache;
  bit [2:0] exp_arprot;
  bit [3:0] exp_awcache;
  bit [2:0] exp_awprot;
  bit keep_writes;  // push completed writes into wr_done_mb

  longint unsigned n_ar;
  longint unsigned n_aw;
  longint unsigned n_r;
  longint unsigned n_w;
  longint unsigned n_b;
  longint unsigned n_rd_done;
  longint unsigned rd_outstanding;
  longint unsigned wr_outstanding;
  // Utilisation window
  bit util_on;
  longint unsigned util_cycles;
  longint unsigned util_r;
  longint unsigned util_w;

  function new(virtual vtm_axi_if vif_i, vtm_tb_cfg cfg_i);
    vif = vif_i;
    cfg = cfg_i;
    wr_done_mb = new();
    set_attr(32'h0000_0303);
    keep_writes = 1'b1;
  endfunction

  // The AXI_ATTR register value the testbench wrote (reset value 0x0000_0303).
  function void set_attr(bit [31:0] v);
    exp_arcache = v[3:0];
    exp_arprot  = v[6:4];
    exp_awcache = v[11:8];
    exp_awprot  = v[14:12];
  endfunction

  function void flush();
    foreach (rd_open[i]) rd_open[i].delete();
    foreach (wr_wait_b[i]) wr_wait_b[i].delete();
    wr_wait_w.delete();
    w_pend_data.delete();
    w_pend_strb.delete();
    w_pend_last.delete();
    rd_outstanding = 0;
    wr_outstanding = 0;
  endfunction

  function void close_w_bursts();
    int last_idx;
    vtm_axi_burst b;
    forever begin
      if (wr_wait_w.size() == 0) return;
      last_idx = -1;
      foreach (w_pend_last[i]) begin
        if (w_pend_last[i]) begin
          last_idx = i;
          break;
        end
      end
      if (last_idx < 0) return;
      b = wr_wait_w.pop_front();
      for (int i = 0; i <= last_idx; i++) begin
        b.wdata.push_back(w_pend_data.pop_front());
        b.wstrb.push_back(w_pend_strb.pop_front());
        void'(w_pend_last.pop_front());
      end
      b.w_done = 1'b1;
      wr_wait_b[b.id].push_back(b);
    end
  endfunction

  task run();
    vtm_axi_burst b;
    forever begin
      @(vif.mon_cb);
      if (!vif.mon_cb.rst_ni) begin
        flush();
        continue;
      end
      if (util_on) begin
        util_cycles++;
        if (vif.mon_cb.rvalid && vif.mon_cb.rready) util_r++;
        if (vif.mon_cb.wvalid && vif.mon_cb.wready) util_w++;
      end
      if (vif.mon_cb.arvalid && vif.mon_cb.arready) begin
        b = new();
        b.is_write = 1'b0;
        b.id = vif.mon_cb.arid;
        b.addr = vif.mon_cb.araddr;
        b.len = vif.mon_cb.arlen;
        b.cache = vif.mon_cb.arcache;
        b.prot = vif.mon_cb.arprot;
        b.t_addr = vif.mon_cb.cycle_i;
        b.seq = n_ar++;
        rd_open[b.id].push_back(b);
        rd_outstanding++;
        vtm_tb_report::debug($sformatf("AXI %s", b.sprint()));
        vtm_tb_report::check(b.cache == exp_arcache && b.prot == exp_arprot, $sformatf(
                             "AXI: ARCACHE/ARPROT %0h/%0h, AXI_ATTR gives %0h/%0h (%s)",
                             b.cache,
                             b.prot,
                             exp_arcache,
                             exp_arprot,
                             b.sprint()
                             ));
      end
      if (vif.mon_cb.rvalid && vif.mon_cb.rready) begin
        n_r++;
        if (rd_open[vif.mon_cb.rid].size() == 0) begin
          vtm_tb_report::error($sformatf(
                               "AXI monitor: R beat of ID %0d with no burst open", vif.mon_cb.rid));
        end else begin
          b = rd_open[vif.mon_cb.rid][0];
          if (vif.mon_cb.rresp[1]) begin
            b.err  = 1'b1;
            b.resp = vif.mon_cb.rresp;
          end
          b.beat++;
          if (vif.mon_cb.rlast) begin
            b.t_done = vif.mon_cb.cycle_i;
            void'(rd_open[vif.mon_cb.rid].pop_front());
            rd_outstanding--;
            n_rd_done++;
            if (b.err) rd_err.push_back(b);
          end
        end
      end
      if (vif.mon_cb.awvalid && vif.mon_cb.awready) begin
        b = new();
        b.is_write = 1'b1;
        b.id = vif.mon_cb.awid;
        b.addr = vif.mon_cb.awaddr;
        b.len = vif.mon_cb.awlen;
        b.cache = vif.mon_cb.awcache;
        b.prot = vif.mon_cb.awprot;
        b.t_addr = vif.mon_cb.cycle_i;
        b.seq = n_aw++;
        wr_wait_w.push_back(b);
        wr_outstanding++;
        vtm_tb_report::debug($sformatf("AXI %s", b.sprint()));
        vtm_tb_report::check(b.cache == exp_awcache && b.prot == exp_awprot, $sformatf(
                             "AXI: AWCACHE/AWPROT %0h/%0h, AXI_ATTR gives %0h/%0h (%s)",
                             b.cache,
                             b.prot,
                             exp_awcache,
                             exp_awprot,
                             b.sprint()
                             ));
      end
      if (vif.mon_cb.wvalid && vif.mon_cb.wready) begin
        n_w++;
        w_pend_data.push_back(vif.mon_cb.wdata);
        w_pend_strb.push_back(vif.mon_cb.wstrb);
        w_pend_last.push_back(vif.mon_cb.wlast);
      end
      close_w_bursts();
      if (vif.mon_cb.bvalid && vif.mon_cb.bready) begin
        n_b++;
        if (wr_wait_b[vif.mon_cb.bid].size() == 0) begin
          vtm_tb_report::error(
              $sformatf("AXI monitor: B of ID %0d with no complete write burst", vif.mon_cb.bid));
        end else begin
          b = wr_wait_b[vif.mon_cb.bid].pop_front();
          b.resp = vif.mon_cb.bresp;
          b.err = vif.mon_cb.bresp[1];
          b.t_done = vif.mon_cb.cycle_i;
          wr_outstanding--;
          if (b.err) wr_err.push_back(b);
          if (keep_writes) wr_done_mb.put(b);
          vtm_tb_report::debug($sformatf("AXI B %s", b.sprint()));
        end
      end
    end
  endtask

  function void util_start();
    util_on = 1'b1;
    util_cycles = 0;
    util_r = 0;
    util_w = 0;
  endfunction

  function void util_stop();
    util_on = 1'b0;
  endfunction

  function bit idle();
    return rd_outstanding == 0 && wr_outstanding == 0 && wr_wait_w.size() == 0;
  endfunction
endclass
