// tilebuf_cmd_driver: plays the job manager for one tile buffer. It holds one credit per slot
// (all SLOTS free after reset), takes tiles from to_send in order, allocates a free slot to each
// (at random among the free ones), plans the tile's fetches for that slot, hands the bursts to
// the read driver after beat_delay cycles and queues the tile command, sent cmd_delay cycles
// after allocation and never before the previous command (commands go in allocation order). A
// slot's credit returns with a tb_jm_slot_free pulse for that slot (tb_jm_slot_free_slot); a
// pulse for a slot that holds no tile is a credit error. Commands that the tile buffer accepted
// are passed to the scoreboard. A reset frees every slot and drops the tiles whose command was
// not yet taken.
class tilebuf_cmd_driver;
  virtual tb_tilebuf_if vif;
  tilebuf_rd_driver rd;
  mailbox #(tilebuf_tile) to_send;
  mailbox #(tilebuf_tile) accepted;  // to the scoreboard, in command order
  int unsigned lanes;
  int unsigned cmd_delay_max;
  int unsigned beat_delay_max;
  int unsigned alloc_gap_max;  // random cycles between allocations
  int unsigned slots;
  bit slot_free[TB_SLOTS_MAX];
  tilebuf_tile cmd_q[$];  // allocated tiles whose command has not been sent
  longint unsigned cmd_release[$];
  tilebuf_tile cur;
  bit cmd_active;
  int unsigned n_alloc;
  int unsigned n_accepted;
  int unsigned n_lost;  // allocated tiles dropped by a reset before their command was taken
  int unsigned slot_use[TB_SLOTS_MAX];
  bit credit_error;
  int unsigned max_in_use;  // most slots allocated at once
  bit hold_error;
  longint unsigned next_alloc_cyc;
  longint unsigned cmd_ready_wait;  // cycles a command waited for jm_tb_cmd_ready

  function new(virtual tb_tilebuf_if vif, tilebuf_rd_driver rd, int unsigned lanes,
               int unsigned slots, mailbox#(tilebuf_tile) accepted);
    this.vif = vif;
    this.slots = slots;
    this.rd = rd;
    this.lanes = lanes;
    this.accepted = accepted;
    to_send = new();
    cmd_delay_max = 0;
    beat_delay_max = 0;
    alloc_gap_max = 0;
    n_alloc = 0;
    n_accepted = 0;
    n_lost = 0;
    credit_error = 0;
    max_in_use = 0;
    hold_error = 0;
    cmd_ready_wait = 0;
    foreach (slot_use[s]) slot_use[s] = 0;
    reset_state();
  endfunction

  function void reset_state();
    foreach (slot_free[s]) slot_free[s] = (s < slots);
    cmd_q.delete();
    cmd_release.delete();
    cmd_active = 0;
    next_alloc_cyc = 0;
  endfunction

  function vtm_tile_cmd_t garbage();
    logic [127:0] r;
    r = {$urandom, $urandom, $urandom, $urandom};
    return r[$bits(vtm_tile_cmd_t)-1:0];
  endfunction

  function void alloc(int unsigned s);
    tilebuf_tile t;
    void'(to_send.try_get(t));
    slot_free[s] = 1'b0;
    slot_use[s]++;
    begin
      int unsigned n;
      n = 0;
      for (int unsigned f = 0; f < slots; f++) n += !slot_free[f];
      if (n > max_in_use) max_in_use = n;
    end
    t.plan(TB_SLOT_W'(s), lanes);
    t.alloc_cyc = vif.cyc;
    cmd_q.push_back(t);
    cmd_release.push_back(vif.cyc + (cmd_delay_max ? $urandom % (cmd_delay_max + 1) : 0));
    foreach (t.bursts[n]) begin
      t.bursts[n].release_cyc = vif.cyc + (beat_delay_max ? $urandom % (beat_delay_max + 1) : 0);
      rd.add(t.bursts[n]);
    end
    n_alloc++;
    next_alloc_cyc = vif.cyc + 1 + (alloc_gap_max ? $urandom % (alloc_gap_max + 1) : 0);
  endfunction

  task run();
    vif.jm_tb_cmd_valid <= 1'b0;
    vif.jm_tb_cmd <= garbage();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        // Tiles allocated whose command was not taken are lost with the reset.
        n_lost += cmd_q.size() + int'(cmd_active);
        reset_state();
        vif.jm_tb_cmd_valid <= 1'b0;
        continue;
      end
      // Command transfer at this edge.
      if (cmd_active) begin
        if (vif.jm_tb_cmd_ready) begin
          cur.accept_cyc = vif.cyc;
          accepted.put(cur);
          n_accepted++;
          cmd_active = 0;
        end else begin
          cmd_ready_wait++;
        end
      end
      // Credit return: the slot of the pulse has drained.
      if (vif.tb_jm_slot_free) begin
        int unsigned fs;
        fs = int'(vif.tb_jm_slot_free_slot);
        if (fs >= slots || slot_free[fs]) credit_error = 1;
        else slot_free[fs] = 1'b1;
      end
      // Allocation of the next tile to a free slot.
      if (to_send.num() > 0 && vif.cyc >= next_alloc_cyc) begin
        int unsigned free[$];
        for (int unsigned f = 0; f < slots; f++) if (slot_free[f]) free.push_back(f);
        if (free.size() > 0) alloc(free[$urandom%free.size()]);
      end
      // Next command.
      if (!cmd_active) begin
        if (cmd_q.size() > 0 && cmd_release[0] <= vif.cyc) begin
          cur = cmd_q.pop_front();
          void'(cmd_release.pop_front());
          vif.jm_tb_cmd_valid <= 1'b1;
          vif.jm_tb_cmd <= cur.cmd();
          cmd_active = 1;
        end else begin
          vif.jm_tb_cmd_valid <= 1'b0;
          vif.jm_tb_cmd <= garbage();
        end
      end
    end
  endtask

  function int unsigned outstanding();
    return to_send.num() + cmd_q.size() + int'(cmd_active);
  endfunction
endclass
