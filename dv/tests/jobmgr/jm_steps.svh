// jm_steps.svh: test steps shared by the tests of tb_jobmgr (included in the testbench top).
// Function: ring set-up and job submission as the programming sequences of the register map
//   describe them (descriptors written into memory at base + 64 * PROD, then the PROD write),
//   waits for a state or for the ring to be empty with a cycle limit, a check that a state holds
//   for a number of cycles, a wait for the models to drain, and the end of a test (leftover
//   expectations, model and scoreboard errors, verdict).

int unsigned sw_prod[NUM_RINGS];  // software's PROD (next entry to fill)

task automatic ring_setup(int r, addr_t base, int unsigned size, int unsigned weight,
                          bit enable = 1'b1);
  bit ok;
  reg_base(r, base, ok);
  if (!ok) sb_err($sformatf("ring %0d: BASE write refused", r));
  reg_size(r, size, ok);
  if (!ok) sb_err($sformatf("ring %0d: SIZE write refused", r));
  sw_prod[r] = 0;
  if (enable) begin
    reg_ctrl(r, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, weight, ok);
    if (!ok) sb_err($sformatf("ring %0d: CTRL enable refused", r));
  end
endtask

// Writes the job at the next entry; the doorbell is a separate step.
function automatic addr_t put_job(int r, jm_job_t j);
  addr_t a;
  // Software keeps at most SIZE - 1 entries outstanding (PROD + 1 never reaches CONS).
  if ((sw_prod[r] + 1) % ring_cfg[r].size == ring_stat[r].cons) begin
    sb_err($sformatf("test: ring %0d full (PROD %0d CONS %0d)", r, sw_prod[r], ring_stat[r].cons));
  end
  a = {ring_cfg[r].base, 6'b0} + addr_t'(64 * sw_prod[r]);
  jm_store(a, j);
  sw_prod[r] = (sw_prod[r] + 1) % ring_cfg[r].size;
  return a;
endfunction

task automatic doorbell(int r);
  bit ok;
  reg_prod(r, sw_prod[r], ok);
  if (!ok) sb_err($sformatf("ring %0d: PROD write %0d refused", r, sw_prod[r]));
endtask

task automatic submit(int r, jm_job_t j);
  void'(put_job(r, j));
  doorbell(r);
endtask

task automatic wait_state(int r, vtm_ring_state_e s, int unsigned limit, string what);
  int unsigned n;
  n = 0;
  while (ring_stat[r].state != s) begin
    @(posedge clk);
    n++;
    if (n > limit) begin
      sb_err($sformatf(
             "%s: ring %0d in %s after %0d cycles, expected %s",
             what,
             r,
             jm_state_name(
                 ring_stat[r].state
             ),
             limit,
             jm_state_name(
                 s
             )
             ));
      return;
    end
  end
endtask

task automatic hold_state(int r, vtm_ring_state_e s, int unsigned n, string what);
  for (int unsigned i = 0; i < n; i++) begin
    @(posedge clk);
    if (ring_stat[r].state != s) begin
      sb_err($sformatf(
             "%s: ring %0d left %s for %s",
             what,
             r,
             jm_state_name(
                 s
             ),
             jm_state_name(
                 ring_stat[r].state
             )
             ));
      return;
    end
  end
endtask

// Every submitted job of the ring completed (CONS reached software's PROD).
task automatic wait_empty(int r, int unsigned limit, string what);
  int unsigned n;
  n = 0;
  while (ring_stat[r].cons != RING_IDX_W'(sw_prod[r])) begin
    @(posedge clk);
    n++;
    if (n > limit) begin
      sb_err($sformatf(
             "%s: ring %0d CONS %0d after %0d cycles, expected %0d (state %s)",
             what,
             r,
             ring_stat[r].cons,
             limit,
             sw_prod[r],
             jm_state_name(
                 ring_stat[r].state
             )
             ));
      return;
    end
  end
endtask

// Ring r (every ring if r < 0) has started `starts` jobs since the reset.
task automatic wait_started(int r, int unsigned starts, int unsigned limit, string what);
  int unsigned n;
  n = 0;
  while ((r < 0 ? sb_n_start : sb_ring_starts[r]) < starts) begin
    @(posedge clk);
    n++;
    if (n > limit) begin
      sb_err($sformatf(
             "%s: %0d job starts after %0d cycles, expected %0d",
             what,
             r < 0 ? sb_n_start : sb_ring_starts[r],
             limit,
             starts
             ));
      return;
    end
  end
endtask

// Nothing left in the models and no expectation open.
task automatic wait_quiet(int unsigned limit, string what);
  int unsigned n;
  bit busy;
  n = 0;
  do begin
    @(posedge clk);
    n++;
    busy = u_rd.desc_pending() != 0 || u_wr.pending() != 0 || tb_busy_slots != 0
        || st_valid || fetch_valid || tb_valid != 0 || order_valid;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (sb_tiles[r].size() != 0 || sb_done[r].size() != 0 || sb_st_inflight[r]) busy = 1'b1;
    end
    if (n > limit) begin
      sb_err($sformatf("%s: not quiet after %0d cycles", what, limit));
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (sb_tiles[r].size() != 0 || sb_done[r].size() != 0) begin
          $display("  ring %0d: state %s, %0d tiles and %0d jobs expected", r, jm_state_name(
                   ring_stat[r].state), sb_tiles[r].size(), sb_done[r].size());
        end
      end
      return;
    end
  end while (busy);
  repeat (10) @(posedge clk);
  sb_check_counts(what);
endtask

task automatic finish_test(string name);
  int unsigned model_errors;
  wait_quiet(20000, "end of test");
  for (int e = 0; e < NUM_QR; e++) begin
    for (int s = 0; s < TB_SLOTS_MAX; s++) begin
      if (sb_fx[e][s].size() != 0) begin
        sb_err($sformatf(
               "engine %0d slot %0d: %0d tile fetches never issued", e, s, sb_fx[e][s].size()));
      end
    end
  end
  model_errors = rd_errors + tb_errors + wr_errors;
  if (sb_n_tiles == 0) sb_err("no tile command seen");
  $display("%s: %0d cycles, %0d descriptors fetched, %0d jobs started, %0d completed, %0d halts,",
           name, cycle, sb_n_desc, sb_n_start, sb_n_done, sb_n_halt);
  $display("%s: %0d job errors, %0d later jobs discarded", name, sb_n_jobfail, sb_n_discard);
  $display("%s: %0d tile commands, %0d tile fetches; %0d scoreboard and %0d model errors", name,
           sb_n_tiles, sb_n_fetch, errors, model_errors);
  if (errors == 0 && model_errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED");
    $fatal(1, "%s failed", name);
  end
endtask

// A random legal job with a small vector count.
function automatic jm_job_t rand_job(int unsigned vmax = 12);
  int unsigned nt;
  int unsigned nr;
  int unsigned g;
  nt = 1 + ($urandom % NT_MAX);
  nr = nt + ($urandom % (NR_MAX - nt + 1));
  case ($urandom % 4)
    0: g = 1 + ($urandom % 4);
    1: g = 5 + ($urandom % 8);
    2: g = 1 + ($urandom % 4096);
    default: g = 1 + ($urandom % 16);
  endcase
  return jm_legal(
      nt, nr, $urandom % (MOD_MAX_I + 1), 1 + ($urandom % K_MAX), g, 1 + ($urandom % vmax)
  );
endfunction

function automatic addr_t rand_ring_base();
  return {8'($urandom), $urandom} & ~addr_t'(63);
endfunction
