// tilebuf_monitor: the QR engine side of the tile buffer. Drives tb_qr_ready (high with
// probability ready_permille per cycle), passes every transferred element to the scoreboard
// with its offer and transfer cycles, records the cycle and slot of every tb_jm_slot_free pulse,
// and checks that an offered element stays valid and unchanged until it is taken.
class tilebuf_monitor;
  virtual tb_tilebuf_if vif;
  mailbox #(tilebuf_out_item) got;
  longint unsigned free_cyc[$];
  int unsigned free_slot[$];
  int unsigned ready_permille;
  int unsigned n_got;
  int unsigned hold_errors;
  int unsigned x_errors;

  function new(virtual tb_tilebuf_if vif, mailbox#(tilebuf_out_item) got);
    this.vif = vif;
    this.got = got;
    ready_permille = 1000;
    n_got = 0;
    hold_errors = 0;
    x_errors = 0;
  endfunction

  task run();
    bit pending;
    vtm_qr_in_t last;
    longint unsigned offer;
    pending = 0;
    vif.tb_qr_ready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        pending = 0;
        continue;
      end
      if ($isunknown(vif.tb_qr_valid) || $isunknown(vif.tb_jm_slot_free)) x_errors++;
      if (pending && (vif.tb_qr_valid !== 1'b1 || vif.tb_qr_data !== last)) hold_errors++;
      if (vif.tb_jm_slot_free === 1'b1) begin
        free_cyc.push_back(vif.cyc);
        free_slot.push_back(int'(vif.tb_jm_slot_free_slot));
      end
      if (vif.tb_qr_valid === 1'b1) begin
        if (!pending) offer = vif.cyc;
        if (vif.tb_qr_ready) begin
          tilebuf_out_item it;
          it = new();
          it.data = vif.tb_qr_data;
          it.xfer_cyc = vif.cyc;
          it.offer_cyc = offer;
          got.put(it);
          n_got++;
          pending = 0;
        end else begin
          pending = 1;
          last = vif.tb_qr_data;
        end
      end else begin
        pending = 0;
      end
      vif.tb_qr_ready <= (($urandom % 1000) < ready_permille);
    end
  endtask
endclass
