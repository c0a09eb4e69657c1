// rep_y_driver: plays the tile buffer's y port. Sends the vectors of the dispatched TILE_Y
// tiles in dispatch order, one whole y vector per transfer, each not before its release cycle;
// after a transfer it may leave valid low for a cycle (probability gap_permille). Holds valid
// and the payload until the unit takes it; random codes while valid is low. Accepted vectors
// go to the scoreboard in order. A vector offered before its group's record was transferred is
// marked (the unit must wait for the record). A reset drops every vector not yet taken.
class rep_y_driver;
  virtual tb_replay_if vif;
  mailbox #(rep_vec) accepted;
  rep_vec q[$];
  int unsigned gap_permille;
  rep_vec cur;
  bit active;
  int unsigned n_sent;
  int unsigned n_early;  // vectors offered before their record was transferred
  longint unsigned stall_cycles;
  longint unsigned acc_log[$];  // cycle of every transfer (the performance test clears it)

  function new(virtual tb_replay_if vif, mailbox#(rep_vec) accepted);
    this.vif = vif;
    this.accepted = accepted;
    gap_permille = 0;
    cur = null;
    active = 0;
    n_sent = 0;
    n_early = 0;
    stall_cycles = 0;
  endfunction

  function void add(rep_vec v);
    q.push_back(v);
  endfunction

  function vtm_rep_in_t garbage();
    logic [255:0] r;
    for (int k = 0; k < 8; k++) r[32*k+:32] = $urandom;
    return r[$bits(vtm_rep_in_t)-1:0];
  endfunction

  task run();
    vif.tb_rep_valid <= 1'b0;
    vif.tb_rep_data  <= garbage();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.tb_rep_valid <= 1'b0;
        q.delete();
        cur = null;
        active = 0;
        continue;
      end
      if (active) begin
        if (vif.tb_rep_ready === 1'b1) begin
          cur.accepted   = 1;
          cur.accept_cyc = vif.cyc;
          cur.grp.n_acc++;
          accepted.put(cur);
          acc_log.push_back(vif.cyc);
          n_sent++;
          cur = null;
          active = 0;
        end else begin
          stall_cycles++;
        end
      end
      if (!active) begin
        if (q.size() > 0 && q[0].release_cyc <= vif.cyc + 1 &&
            !(gap_permille != 0 && ($urandom % 1000) < gap_permille)) begin
          cur = q.pop_front();
          cur.offered = 1;
          cur.offer_cyc = vif.cyc + 1;
          // Early: the group's record had not been transferred when the vector is offered.
          if (!cur.grp.rec_sent) begin
            cur.offered_early = 1;
            n_early++;
          end
          vif.tb_rep_valid <= 1'b1;
          vif.tb_rep_data  <= cur.data;
          active = 1;
        end else begin
          vif.tb_rep_valid <= 1'b0;
          vif.tb_rep_data  <= garbage();
        end
      end
    end
  endtask

  function int unsigned outstanding();
    return q.size() + int'(active);
  endfunction
endclass
