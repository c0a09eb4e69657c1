// vtm_apb_monitor: passive observer of the APB4 port: counts transfers and PSLVERR answers and
// reports an unknown PRDATA on a successful read. Phase rules are checked by the bound checker
// vtm_top_apb_chk.
class vtm_apb_monitor;
  virtual vtm_apb_if vif;
  longint unsigned   n_rd;
  longint unsigned   n_wr;
  longint unsigned   n_err;

  function new(virtual vtm_apb_if vif_i);
    vif = vif_i;
  endfunction

  task run();
    forever begin
      @(posedge vif.pclk_i);
      if (!vif.presetn_i) continue;
      if (vif.psel && vif.penable && vif.pready) begin
        if (vif.pwrite) n_wr++;
        else n_rd++;
        if (vif.pslverr) n_err++;
        if (!vif.pwrite && !vif.pslverr && $isunknown(vif.prdata))
          vtm_tb_report::error($sformatf("APB: PRDATA unknown for read of 0x%03h", vif.paddr));
      end
    end
  endtask
endclass
