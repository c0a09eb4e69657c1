// vtm_irq_if: the block's level interrupts and the core clock they are registered on.
interface vtm_irq_if (
    input logic            clk_i,
    input logic            rst_ni,
    input longint unsigned cycle_i
);
  logic irq_done;
  logic irq_error;
  logic irq_cnt_ovf;
  logic irq_trace_full;

  clocking cb @(posedge clk_i);
    default input #1step;
    input irq_done, irq_error, irq_cnt_ovf, irq_trace_full;
    input rst_ni;
    input cycle_i;
  endclocking
endinterface
