// lane_kill_driver: drives kill_mask the way the job manager does: a context's bit, once set,
// stays set for at least hold_cycles and while the scoreboard still expects a vector of that
// context from the lane; it is cleared only when none is outstanding. Sets a random context's
// bit with probability set_permille per cycle.
class lane_kill_driver;
  virtual tb_lane_if vif;
  int unsigned set_permille;
  int unsigned hold_cycles;
  int unsigned outstanding[CTX_LIMIT];  // kept by the scoreboard

  function new(virtual tb_lane_if vif);
    this.vif = vif;
    set_permille = 0;
    hold_cycles = 300;
    foreach (outstanding[c]) outstanding[c] = 0;
  endfunction

  task run();
    vtm_ctx_mask_t mask;
    int unsigned   age  [CTX_LIMIT];
    mask = '0;
    vif.kill_mask <= '0;
    forever begin
      @(posedge vif.clk);
      for (int c = 0; c < CTX_LIMIT; c++) begin
        if (mask[c]) age[c]++;
        if (mask[c] && outstanding[c] == 0 && age[c] >= hold_cycles) mask[c] = 1'b0;
      end
      if (($urandom % 1000) < set_permille) begin
        int unsigned c;
        c = $urandom % CTX_LIMIT;
        if (!mask[c]) age[c] = 0;
        mask[c] = 1'b1;
      end
      vif.kill_mask <= mask;
    end
  endtask
endclass
