// qr_dist_monitor: the distributor side of the QR engine. Drives qr_dist_ready from its ready
// pattern, passes every transferred vector to the scoreboard with its offer and transfer
// cycles, and checks that an offered vector stays valid and unchanged until it is taken and
// that valid is never X out of reset.
class qr_dist_monitor;
  virtual tb_qr_if vif;
  mailbox #(qr_out_vec) got;
  qr_ready_gen ready;
  int unsigned n_got;
  int unsigned hold_errors;
  int unsigned x_errors;

  function new(virtual tb_qr_if vif, mailbox#(qr_out_vec) got);
    this.vif = vif;
    this.got = got;
    ready = new();
    n_got = 0;
    hold_errors = 0;
    x_errors = 0;
  endfunction

  task run();
    bit pending;
    vtm_qr_vec_t last;
    longint unsigned offer;
    pending = 0;
    vif.qr_dist_ready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        pending = 0;
        continue;
      end
      if ($isunknown(vif.qr_dist_valid)) x_errors++;
      if (pending && (vif.qr_dist_valid !== 1'b1 || vif.qr_dist_data !== last)) hold_errors++;
      if (vif.qr_dist_valid === 1'b1) begin
        if (!pending) offer = vif.cyc;
        if (vif.qr_dist_ready) begin
          qr_out_vec o;
          o = new();
          o.data = vif.qr_dist_data;
          o.offer_cyc = offer;
          o.xfer_cyc = vif.cyc;
          got.put(o);
          n_got++;
          pending = 0;
        end else begin
          pending = 1;
          last = vif.qr_dist_data;
        end
      end else begin
        pending = 0;
      end
      vif.qr_dist_ready <= ready.next();
    end
  endtask
endclass
