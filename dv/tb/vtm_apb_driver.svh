// vtm_apb_driver: APB4 requester. One transfer at a time (a semaphore orders the callers):
// setup phase, access phase, wait for PREADY. PSTRB is all ones for writes unless the caller
// gives strb, PPROT 0. rd_seq makes a run of reads back to back: each setup phase follows the
// previous access phase with no idle cycle between them, as APB4 allows. A transfer
// that sees PRESETn low ends without a response (ok = 0); one that waits longer than the
// configured number of APB cycles is reported as an error.
class vtm_apb_driver;
  virtual vtm_apb_if vif;
  virtual vtm_ctl_if ctl;
  vtm_tb_cfg cfg;
  semaphore lock;
  longint unsigned last_setup_cycle;  // core cycle of the last transfer's setup phase
  longint unsigned n_xfer;

  function new(virtual vtm_apb_if vif_i, virtual vtm_ctl_if ctl_i, vtm_tb_cfg cfg_i);
    vif  = vif_i;
    ctl  = ctl_i;
    cfg  = cfg_i;
    lock = new(1);
  endfunction

  task idle();
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.paddr <= '0;
    vif.cb.pwdata <= '0;
    vif.cb.pstrb <= '0;
    vif.cb.pprot <= '0;
  endtask

  task xfer(input bit wr, input bit [APB_AW-1:0] addr, input bit [31:0] wdata,
            output bit [31:0] rdata, output bit slverr, output bit ok, input bit [3:0] strb = 4'hF);
    int unsigned n;
    lock.get(1);
    ok = 1'b0;
    slverr = 1'b0;
    rdata = '0;
    @(vif.cb);
    if (vif.cb.presetn_i) begin
      vif.cb.psel <= 1'b1;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite <= wr;
      vif.cb.paddr <= addr;
      vif.cb.pwdata <= wr ? wdata : 32'h0;
      vif.cb.pstrb <= wr ? strb : 4'h0;
      vif.cb.pprot <= 3'b000;
      last_setup_cycle = ctl.cycle;
      @(vif.cb);
      vif.cb.penable <= 1'b1;
      n = 0;
      forever begin
        @(vif.cb);
        if (!vif.cb.presetn_i) break;
        if (vif.cb.pready) begin
          ok = 1'b1;
          rdata = vif.cb.prdata;
          slverr = vif.cb.pslverr;
          break;
        end
        n++;
        if (n > cfg.apb_timeout) begin
          vtm_tb_report::error($sformatf(
                               "APB: no PREADY within %0d cycles (%s 0x%03h)",
                               cfg.apb_timeout,
                               wr ? "write" : "read",
                               addr
                               ));
          break;
        end
      end
      vif.cb.psel <= 1'b0;
      vif.cb.penable <= 1'b0;
      n_xfer++;
    end
    lock.put(1);
  endtask

  // Reads of addr[0], addr[1], ... back to back (the caller holds the bus for the whole run).
  // ok = 0 when a transfer saw PRESETn low or had no PREADY in time; the run stops there.
  task rd_seq(input bit [APB_AW-1:0] addr[$], output bit [31:0] rdata[$], output bit slverr[$],
              output bit ok);
    int unsigned n;
    lock.get(1);
    ok = 1'b1;
    rdata.delete();
    slverr.delete();
    @(vif.cb);
    foreach (addr[i]) begin
      if (!vif.cb.presetn_i) begin
        ok = 1'b0;
        break;
      end
      vif.cb.psel <= 1'b1;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite <= 1'b0;
      vif.cb.paddr <= addr[i];
      vif.cb.pwdata <= 32'h0;
      vif.cb.pstrb <= 4'h0;
      vif.cb.pprot <= 3'b000;
      last_setup_cycle = ctl.cycle;
      @(vif.cb);
      vif.cb.penable <= 1'b1;
      n = 0;
      forever begin
        @(vif.cb);
        if (!vif.cb.presetn_i) begin
          ok = 1'b0;
          break;
        end
        if (vif.cb.pready) begin
          rdata.push_back(vif.cb.prdata);
          slverr.push_back(vif.cb.pslverr);
          break;
        end
        n++;
        if (n > cfg.apb_timeout) begin
          vtm_tb_report::error(
              $sformatf("APB: no PREADY within %0d cycles (read 0x%03h)", cfg.apb_timeout, addr[i]
              ));
          ok = 1'b0;
          break;
        end
      end
      n_xfer++;
      if (!ok) break;
    end
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    lock.put(1);
  endtask
endclass
