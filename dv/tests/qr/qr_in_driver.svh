// qr_in_driver: plays the tile buffer in front of the QR engine. Sends each tile's elements in
// the input schedule (qr_tile.sample), one per transfer: hdr with the first element (random
// codes on the others when hdr_garbage is set, since the header is only valid with first),
// first, last and the tile's err flag on every element. Holds valid and the payload until the
// engine takes the element. After a transfer it may leave valid low for a cycle (probability
// gap_permille) and between tiles for 0 .. tile_gap_max cycles; with both 0 the elements of
// back-to-back tiles are offered in every cycle. With tile_period set, the first elements are
// offered on a grid of that many cycles (tile k not before the first tile's offer + k periods;
// a tile whose grid cycle has passed starts as soon as the previous one has been taken). Tiles
// whose first element was taken go to the scoreboard in order. A reset drops the current tile.
class qr_in_driver;
  virtual tb_qr_if vif;
  mailbox #(qr_tile) to_send;
  mailbox #(qr_tile) sent;
  int unsigned gap_permille;
  int unsigned tile_gap_max;
  int unsigned tile_period;
  longint unsigned grid_cyc;  // grid cycle of the next tile (tile_period set)
  bit grid_started;
  bit hdr_garbage;
  qr_tile cur;
  int unsigned pos;
  bit active;
  longint unsigned idle_until;
  int unsigned n_elems;
  int unsigned n_tiles;
  int unsigned n_dropped;  // tiles dropped by a reset before their first element was taken
  int unsigned n_dropped_rec;  // of them, tiles with a direction record
  longint unsigned stall_cycles;  // cycles with valid high and ready low

  function new(virtual tb_qr_if vif, mailbox#(qr_tile) sent);
    this.vif = vif;
    this.sent = sent;
    to_send = new();
    gap_permille = 0;
    tile_gap_max = 0;
    tile_period = 0;
    grid_cyc = 0;
    grid_started = 0;
    hdr_garbage = 1;
    cur = null;
    pos = 0;
    active = 0;
    idle_until = 0;
    n_elems = 0;
    n_tiles = 0;
    n_dropped = 0;
    n_dropped_rec = 0;
    stall_cycles = 0;
  endfunction

  function vtm_qr_in_t garbage();
    logic [191:0] r;
    r = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return r[$bits(vtm_qr_in_t)-1:0];
  endfunction

  function vtm_qr_in_t element(qr_tile t, int unsigned p);
    vtm_qr_in_t e;
    e = garbage();
    if (p == 0 || !hdr_garbage) e.hdr = t.hdr;
    e.sample = t.sample(p);
    e.first = (p == 0);
    e.last = (p == t.elems() - 1);
    e.err = t.err;
    return e;
  endfunction

  task run();
    vif.tb_qr_valid <= 1'b0;
    vif.tb_qr_data  <= garbage();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.tb_qr_valid <= 1'b0;
        // A tile whose first element was not taken never entered the engine.
        if (cur != null && pos == 0) begin
          n_dropped++;
          if (cur.has_rec()) n_dropped_rec++;
        end
        active = 0;
        cur = null;
        grid_started = 0;
        continue;
      end
      if (active) begin
        if (vif.tb_qr_ready === 1'b1) begin
          if (pos == 0) begin
            cur.first_accept_cyc = vif.cyc;
            sent.put(cur);
          end
          n_elems++;
          active = 0;
          if (pos == cur.elems() - 1) begin
            cur.last_accept_cyc = vif.cyc;
            cur = null;
            n_tiles++;
            idle_until = vif.cyc + 1 + (tile_gap_max ? $urandom % (tile_gap_max + 1) : 0);
          end else begin
            pos++;
          end
        end else begin
          stall_cycles++;
        end
      end
      if (!active) begin
        if (cur == null && to_send.num() > 0 && vif.cyc + 1 >= idle_until &&
            (tile_period == 0 || !grid_started || vif.cyc + 1 >= grid_cyc)) begin
          void'(to_send.try_get(cur));
          pos = 0;
          if (tile_period != 0) begin
            if (!grid_started) grid_cyc = vif.cyc + 1;
            grid_started = 1;
            cur.grid_cyc = grid_cyc;
            grid_cyc += tile_period;
          end
        end
        if (cur != null && !(gap_permille != 0 && ($urandom % 1000) < gap_permille)) begin
          vif.tb_qr_valid <= 1'b1;
          vif.tb_qr_data  <= element(cur, pos);
          active = 1;
        end else begin
          vif.tb_qr_valid <= 1'b0;
          vif.tb_qr_data  <= garbage();
        end
      end
    end
  endtask

  function int unsigned outstanding();
    return to_send.num() + (cur != null);
  endfunction
endclass
