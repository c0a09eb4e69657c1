// wrdma_vec_driver: the output reorder's side of vtm_wr_vec_t (valid/ready). Offers the
// dispatched vectors in order, each after a random wait (valid_pct per cycle), and holds valid
// and data until ready; with valid low the data lines carry random values. Reports each
// accepted vector to the scoreboard and the job-manager model.
class wrdma_vec_driver;
  virtual tb_wrdma_if vif;
  wrdma_cfg cfg;
  wrdma_scoreboard sb;
  wrdma_jm jm;
  vtm_rng rng;
  wrdma_vec q[$];
  wrdma_vec cur;
  longint unsigned n_acc;
  longint unsigned n_stall;  // cycles with valid high and ready low

  function new(virtual tb_wrdma_if vif_i, wrdma_cfg cfg_i, wrdma_scoreboard sb_i);
    vif = vif_i;
    cfg = cfg_i;
    sb  = sb_i;
    rng = new(64'(cfg.seed) * 64'd41 + 64'd1);
  endfunction

  function void drive_idle();
    vif.rob_valid = 1'b0;
    vif.rob_vec   = '0;
  endfunction

  function void drive(longint unsigned now);
    bit [511:0] r;
    if (cur == null && q.size() > 0 && rng.pct(cfg.valid_pct)) cur = q.pop_front();
    if (cur != null) begin
      vif.rob_valid = 1'b1;
      vif.rob_vec   = cur.pack();
    end else begin
      for (int i = 0; i < 8; i++) r[64*i+:64] = rng.next();
      vif.rob_valid = 1'b0;
      vif.rob_vec   = r[$bits(vtm_wr_vec_t)-1:0];
    end
  endfunction

  function void sample (longint unsigned now);
    if (cur == null) return;
    if (vif.rob_ready === 1'b1) begin
      sb.on_vec(cur, now);
      jm.on_vec_accepted(cur, now);
      cur = null;
      n_acc++;
    end else begin
      n_stall++;
    end
  endfunction

  function bit idle();
    return cur == null && q.size() == 0;
  endfunction
endclass
