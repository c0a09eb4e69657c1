// wrdma_status_driver: the job manager's side of vtm_status_wr_t (valid/ready). Offers the
// queued status write-back requests in order, each after a random wait (st_valid_pct per
// cycle), holding valid and data until ready; random data lines while valid is low.
class wrdma_status_driver;
  virtual tb_wrdma_if vif;
  wrdma_cfg cfg;
  wrdma_scoreboard sb;
  vtm_rng rng;
  wrdma_status q[$];
  wrdma_status cur;
  int unsigned n_acc;

  function new(virtual tb_wrdma_if vif_i, wrdma_cfg cfg_i, wrdma_scoreboard sb_i);
    vif = vif_i;
    cfg = cfg_i;
    sb  = sb_i;
    rng = new(64'(cfg.seed) * 64'd43 + 64'd1);
  endfunction

  function void drive_idle();
    vif.st_valid = 1'b0;
    vif.st = '0;
  endfunction

  function void drive(longint unsigned now);
    bit [127:0] r;
    if (cur == null && q.size() > 0 && rng.pct(cfg.st_valid_pct)) cur = q.pop_front();
    if (cur != null) begin
      vif.st_valid = 1'b1;
      vif.st = cur.pack();
    end else begin
      r = {rng.next(), rng.next()};
      vif.st_valid = 1'b0;
      vif.st = r[$bits(vtm_status_wr_t)-1:0];
    end
  endfunction

  function void sample (longint unsigned now);
    if (cur != null && vif.st_ready === 1'b1) begin
      sb.on_status(cur, now);
      cur = null;
      n_acc++;
    end
  endfunction

  function bit idle();
    return cur == null && q.size() == 0;
  endfunction
endclass
