// lane_monitor: drives lane_rob_ready (always 1, or 1 with probability ready_permille per cycle
// for output back-pressure) and passes every accepted vtm_lane_out_t to the scoreboard. Checks
// that a valid output is held (with stable data) until it is accepted.
class lane_monitor;
  virtual tb_lane_if vif;
  mailbox #(vtm_lane_out_t) got;
  int unsigned ready_permille;
  int unsigned n_got;
  int unsigned hold_errors;

  function new(virtual tb_lane_if vif, mailbox#(vtm_lane_out_t) got);
    this.vif = vif;
    this.got = got;
    ready_permille = 1000;
    n_got = 0;
    hold_errors = 0;
  endfunction

  task run();
    bit pending;
    vtm_lane_out_t last;
    pending = 0;
    vif.lane_rob_ready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        pending = 0;
        continue;
      end
      if (pending && (!vif.lane_rob_valid || vif.lane_rob_data != last)) hold_errors++;
      pending = 0;
      if (vif.lane_rob_valid && vif.lane_rob_ready) begin
        got.put(vif.lane_rob_data);
        n_got++;
      end else if (vif.lane_rob_valid) begin
        pending = 1;
        last = vif.lane_rob_data;
      end
      vif.lane_rob_ready <= (($urandom % 1000) < ready_permille);
    end
  endtask
endclass
