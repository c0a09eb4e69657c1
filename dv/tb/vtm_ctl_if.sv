// vtm_ctl_if: clocks, resets, test mode and the core cycle counter of the testbench.
// The counter gives every component the same time stamp in core cycles.
interface vtm_ctl_if (
    input logic clk_i,
    input logic pclk_i
);
  // Test mode off from time 0; both resets fall at 0.25 ns, before the first edge of either
  // clock, and stay asserted until the environment releases them. The falling edge is what
  // the asynchronous-reset flops of the design act on: a reset held low from time 0 gives the
  // simulator no edge, and such a flop would keep its random initial value while it is low.
  logic            rst_n = 1'b1;
  logic            presetn = 1'b1;
  logic            test_mode = 1'b0;
  longint unsigned cycle;

  // Starts at 0 (a testbench variable, not design state).
  longint unsigned cycle_q = 0;
  always @(posedge clk_i) cycle_q <= cycle_q + 1;
  assign cycle = cycle_q;

  initial begin
    #0.25;
    rst_n   = 1'b0;
    presetn = 1'b0;
  end

  clocking cb @(posedge clk_i);
    default input #1step;
    input cycle;
  endclocking
endinterface
