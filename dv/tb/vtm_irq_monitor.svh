// vtm_irq_monitor: watches the four level interrupts. Keeps the rising edges and the last cycle
// each output was high, checks that no output is unknown out of reset and that the counter
// overflow and trace-full outputs stay low while their IRQ_ENABLE bit, as the register driver
// last wrote it (en), is 0.
class vtm_irq_monitor;
  virtual vtm_irq_if vif;
  bit done_q;
  bit err_q;
  longint unsigned n_done_rise;
  longint unsigned n_err_rise;
  longint unsigned last_done_rise;
  longint unsigned last_err_rise;
  longint unsigned last_done_high;
  longint unsigned last_err_high;
  bit seen_done_high;
  bit seen_err_high;
  bit [3:0] en;  // IRQ_ENABLE as last written
  bit ovf_q;
  bit tfull_q;
  longint unsigned n_ovf_rise;
  longint unsigned n_tfull_rise;

  function new(virtual vtm_irq_if vif_i);
    vif = vif_i;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_ni) begin
        done_q  = 1'b0;
        err_q   = 1'b0;
        ovf_q   = 1'b0;
        tfull_q = 1'b0;
        en      = '0;
        continue;
      end
      if ($isunknown(
              {vif.cb.irq_done, vif.cb.irq_error, vif.cb.irq_cnt_ovf, vif.cb.irq_trace_full}
          ))
        vtm_tb_report::error("IRQ: an interrupt output is unknown out of reset");
      if (vif.cb.irq_cnt_ovf === 1'b1 && !en[IRQ_CNT_OVF])
        vtm_tb_report::error("IRQ: irq_cnt_ovf_o high while IRQ_ENABLE bit 2 is 0");
      if (vif.cb.irq_trace_full === 1'b1 && !en[IRQ_TRACE_FULL])
        vtm_tb_report::error("IRQ: irq_trace_full_o high while IRQ_ENABLE bit 3 is 0");
      if (vif.cb.irq_cnt_ovf === 1'b1 && !ovf_q) n_ovf_rise++;
      if (vif.cb.irq_trace_full === 1'b1 && !tfull_q) n_tfull_rise++;
      ovf_q   = (vif.cb.irq_cnt_ovf === 1'b1);
      tfull_q = (vif.cb.irq_trace_full === 1'b1);
      if (vif.cb.irq_done === 1'b1) begin
        if (!done_q) begin
          n_done_rise++;
          last_done_rise = vif.cb.cycle_i;
        end
        last_done_high = vif.cb.cycle_i;
        seen_done_high = 1'b1;
      end
      if (vif.cb.irq_error === 1'b1) begin
        if (!err_q) begin
          n_err_rise++;
          last_err_rise = vif.cb.cycle_i;
        end
        last_err_high = vif.cb.cycle_i;
        seen_err_high = 1'b1;
      end
      done_q = (vif.cb.irq_done === 1'b1);
      err_q  = (vif.cb.irq_error === 1'b1);
    end
  endtask

  function bit any_high();
    return done_q || err_q;
  endfunction

  // Wait until an interrupt is high or max_cycles core cycles have passed.
  task wait_any(longint unsigned max_cycles);
    longint unsigned n;
    n = 0;
    while (!(done_q || err_q) && n < max_cycles) begin
      @(vif.cb);
      n++;
    end
  endtask
endclass
