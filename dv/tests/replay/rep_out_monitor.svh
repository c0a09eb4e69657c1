// rep_out_monitor: the distributor side of the rotation replay. Drives rep_dist_ready from its
// ready pattern, passes every transferred z vector to the scoreboard with its offer and
// transfer cycles, and checks that an offered vector stays valid and unchanged until it is
// taken and that valid is never X out of reset.
class rep_out_monitor;
  virtual tb_replay_if vif;
  mailbox #(rep_out_item) got;
  rep_ready_gen ready;
  int unsigned n_got;
  int unsigned hold_errors;
  int unsigned x_errors;
  longint unsigned out_log[$];  // cycle of every transfer (the performance test clears it)

  function new(virtual tb_replay_if vif, mailbox#(rep_out_item) got);
    this.vif = vif;
    this.got = got;
    ready = new();
    n_got = 0;
    hold_errors = 0;
    x_errors = 0;
  endfunction

  task run();
    bit pending;
    vtm_rep_vec_t last;
    longint unsigned offer;
    pending = 0;
    vif.rep_dist_ready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        pending = 0;
        vif.rep_dist_ready <= ready.next();
        continue;
      end
      if ($isunknown(
              vif.rep_dist_valid
          ) || $isunknown(
              vif.qr_rep_ready
          ) || $isunknown(
              vif.tb_rep_ready
          )) begin
        x_errors++;
      end
      if (pending && (vif.rep_dist_valid !== 1'b1 || vif.rep_dist_data !== last)) hold_errors++;
      if (vif.rep_dist_valid === 1'b1) begin
        if (!pending) offer = vif.cyc;
        if (vif.rep_dist_ready) begin
          rep_out_item o;
          o = new();
          o.data = vif.rep_dist_data;
          o.offer_cyc = offer;
          o.xfer_cyc = vif.cyc;
          got.put(o);
          out_log.push_back(vif.cyc);
          n_got++;
          pending = 0;
        end else begin
          pending = 1;
          last = vif.rep_dist_data;
        end
      end else begin
        pending = 0;
      end
      vif.rep_dist_ready <= ready.next();
    end
  endtask
endclass
