// tilebuf_rep_monitor: the rotation replay side of the tile buffer. Drives tb_rep_ready (high
// with probability ready_permille per cycle, and with probability burst_permille per cycle a
// stall of 1 .. burst_max cycles), passes every transferred y vector to the scoreboard with its
// offer and transfer cycles, and checks that an offered vector stays valid and unchanged until
// it is taken and that valid is never X out of reset.
class tilebuf_rep_monitor;
  virtual tb_tilebuf_if vif;
  mailbox #(tilebuf_rep_item) got;
  int unsigned ready_permille;
  int unsigned burst_permille;
  int unsigned burst_max;
  int unsigned burst_left;
  int unsigned n_got;
  int unsigned hold_errors;
  int unsigned x_errors;
  longint unsigned stall_cycles;  // cycles with tb_rep_valid high and tb_rep_ready low

  function new(virtual tb_tilebuf_if vif, mailbox#(tilebuf_rep_item) got);
    this.vif = vif;
    this.got = got;
    ready_permille = 1000;
    burst_permille = 0;
    burst_max = 0;
    burst_left = 0;
    n_got = 0;
    hold_errors = 0;
    x_errors = 0;
    stall_cycles = 0;
  endfunction

  function bit next_ready();
    if (burst_left == 0 && burst_max != 0 && ($urandom % 1000) < burst_permille) begin
      burst_left = 1 + $urandom % burst_max;
    end
    if (burst_left != 0) begin
      burst_left--;
      return 1'b0;
    end
    return ($urandom % 1000) < ready_permille;
  endfunction

  task run();
    bit pending;
    vtm_rep_in_t last;
    longint unsigned offer;
    pending = 0;
    vif.tb_rep_ready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        pending = 0;
        continue;
      end
      if ($isunknown(vif.tb_rep_valid)) x_errors++;
      if (pending && (vif.tb_rep_valid !== 1'b1 || vif.tb_rep_data !== last)) hold_errors++;
      if (vif.tb_rep_valid === 1'b1) begin
        if (!pending) offer = vif.cyc;
        if (vif.tb_rep_ready) begin
          tilebuf_rep_item it;
          it = new();
          it.data = vif.tb_rep_data;
          it.xfer_cyc = vif.cyc;
          it.offer_cyc = offer;
          got.put(it);
          n_got++;
          pending = 0;
        end else begin
          pending = 1;
          last = vif.tb_rep_data;
          stall_cycles++;
        end
      end else begin
        pending = 0;
      end
      vif.tb_rep_ready <= next_ready();
    end
  endtask
endclass
