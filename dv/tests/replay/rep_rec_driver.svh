// rep_rec_driver: plays the QR engine's record port. Sends the direction record of each
// allocated group with its TILE_H header (rec, rec_gen), in allocation order (the order of the
// TILE_H tiles), each not before its release cycle; after a transfer it may leave valid low for
// a cycle (probability gap_permille). Holds valid, record and header until the unit takes them;
// random codes on both while valid is low. Records the offer and transfer cycles in the group.
// A reset drops every record not yet taken (the job-manager model drops the groups).
class rep_rec_driver;
  virtual tb_replay_if vif;
  rep_group q[$];
  int unsigned gap_permille;
  rep_group cur;
  bit active;
  int unsigned n_sent;
  longint unsigned stall_cycles;

  function new(virtual tb_replay_if vif);
    this.vif = vif;
    gap_permille = 0;
    cur = null;
    active = 0;
    n_sent = 0;
    stall_cycles = 0;
  endfunction

  function void add(rep_group g);
    q.push_back(g);
  endfunction

  function logic [DIRREC_BITS-1:0] garbage_rec();
    logic [32*18-1:0] r;
    for (int k = 0; k < 18; k++) r[32*k+:32] = $urandom;
    return r[DIRREC_BITS-1:0];
  endfunction

  task run();
    vif.qr_rep_valid <= 1'b0;
    vif.qr_rep_rec   <= garbage_rec();
    vif.qr_rep_hdr   <= tb_replay_rand_hdr();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.qr_rep_valid <= 1'b0;
        q.delete();
        cur = null;
        active = 0;
        continue;
      end
      if (active) begin
        if (vif.qr_rep_ready === 1'b1) begin
          cur.rec_sent = 1;
          cur.rec_xfer_cyc = vif.cyc;
          n_sent++;
          cur = null;
          active = 0;
        end else begin
          stall_cycles++;
        end
      end
      if (!active) begin
        if (q.size() > 0 && q[0].rec_release_cyc <= vif.cyc + 1 &&
            !(gap_permille != 0 && ($urandom % 1000) < gap_permille)) begin
          cur = q.pop_front();
          cur.rec_offer_cyc = vif.cyc + 1;
          vif.qr_rep_valid <= 1'b1;
          vif.qr_rep_rec   <= cur.rec_vec();
          vif.qr_rep_hdr   <= cur.hdr_h;
          active = 1;
        end else begin
          vif.qr_rep_valid <= 1'b0;
          vif.qr_rep_rec   <= garbage_rec();
          vif.qr_rep_hdr   <= tb_replay_rand_hdr();
        end
      end
    end
  endtask

  function int unsigned outstanding();
    return q.size() + int'(active);
  endfunction
endclass
