// tb_vtm_wrr_arb: self-checking random test of vtm_wrr_arb against a weighted round-robin model.
// The model keeps a priority index p, a holder h and the grants h has taken in its run: the
// grant goes to the first requester found searching p, p+1, ... (wrapping). A taken grant to g
// continues g's run (or starts one); when the run reaches max(weight[g], 1) grants, p moves to
// the requester after g, otherwise p stays on g. A holder that stops requesting ends its run and
// p moves past it. Weights change at random times, requests are random and mostly persistent,
// advance_i is random, resets hit under traffic. Checked every cycle: grant_o and grant_idx_o
// against the model, and that no persistent requester waits for more than
// (N-1) * (2^WEIGHT_W - 1) taken grants to others.
module tb_vtm_wrr_arb #(
    parameter int unsigned N        = 4,
    parameter int unsigned WEIGHT_W = 4,
    parameter int unsigned SEED     = 1
);

  localparam int IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned WaitBound = (N - 1) * ((2 ** WEIGHT_W) - 1);

  logic                                 clk;
  logic                                 rst_n;
  logic        [   N-1:0]               req;
  logic        [   N-1:0]               grant;
  logic        [IdxW-1:0]               grant_idx;
  logic                                 advance;
  logic        [   N-1:0][WEIGHT_W-1:0] weight;

  int unsigned                          rng_state;
  int unsigned                          errors;
  int unsigned                          taken_grants;
  int unsigned                          resets;
  int unsigned                          model_ptr;
  int unsigned                          model_holder;  // N: no holder
  int unsigned                          model_run;
  int unsigned                          weight_eff;
  int unsigned                          wait_cnt                      [N];
  int unsigned                          max_wait;
  int unsigned                          req_pct;
  int unsigned                          adv_pct;
  int unsigned                          cycle;

  vtm_wrr_arb #(
      .N       (N),
      .WEIGHT_W(WEIGHT_W)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .weight_i   (weight),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (advance)
  );

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rnd() % 100) < pct;
  endfunction

  // Model grant: index of the first requester from model_ptr on, N when nobody requests.
  function automatic int unsigned model_grant(logic [N-1:0] r);
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned i = (model_ptr + k) % N;
      if (r[i]) begin
        return i;
      end
    end
    return N;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    int unsigned g;
    logic [N-1:0] req_next;
    if (!rst_n) begin
      model_ptr = 0;
      model_holder = N;
      model_run = 0;
      for (int unsigned i = 0; i < N; i++) begin
        wait_cnt[i] = 0;
      end
      req     <= '0;
      advance <= 1'b0;
    end else begin
      g = model_grant(req);
      if (g == N) begin
        if (grant !== '0) begin
          $error("grant %b with no request", grant);
          errors++;
        end
      end else begin
        if (grant !== (N'(1) << g) || grant_idx !== IdxW'(g)) begin
          $error("req %b ptr %0d: grant %b idx %0d, expected requester %0d", req, model_ptr, grant,
                 grant_idx, g);
          errors++;
        end
      end
      req_next = req;
      for (int unsigned i = 0; i < N; i++) begin
        if (advance && g != N && g != i && req[i]) begin
          wait_cnt[i]++;
          if (wait_cnt[i] > max_wait) begin
            max_wait = wait_cnt[i];
          end
          if (wait_cnt[i] > WaitBound) begin
            $error("requester %0d waited %0d taken grants", i, wait_cnt[i]);
            errors++;
          end
        end
        // Served requests drop or renew; a few requests are withdrawn before service.
        if (advance && g == i) begin
          wait_cnt[i] = 0;
          req_next[i] = chance(req_pct);
        end else if (!req[i]) begin
          req_next[i] = chance(req_pct);
        end else if (chance(2)) begin
          req_next[i] = 1'b0;
          wait_cnt[i] = 0;
        end
      end
      if (model_holder != N && !req[model_holder]) begin
        model_ptr = (model_holder + 1) % N;
        model_holder = N;
        model_run = 0;
      end
      if (advance && g != N) begin
        weight_eff = (weight[g] == 0) ? 1 : int'(weight[g]);
        model_run  = (model_holder == g) ? model_run + 1 : 1;
        if (model_run >= weight_eff) begin
          model_ptr = (g + 1) % N;
          model_holder = N;
          model_run = 0;
        end else begin
          model_ptr = g;
          model_holder = g;
        end
        taken_grants++;
      end
      req     <= req_next;
      advance <= chance(adv_pct);
    end
  end

  initial begin
    rng_state = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    errors = 0;
    taken_grants = 0;
    resets = 0;
    max_wait = 0;
    req_pct = 50;
    adv_pct = 50;
    req = '0;
    advance = 1'b0;
    weight = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if ((cycle % 500) == 0) begin
        req_pct = 5 + (rnd() % 96);
        adv_pct = 20 + (rnd() % 81);
      end
      if ((cycle % 2000) == 0) begin
        #1;
        for (int unsigned i = 0; i < N; i++) begin
          weight[i] = WEIGHT_W'(rnd());
        end
      end
      if (chance(1) && chance(20)) begin
        #2 rst_n = 1'b0;
        resets++;
        repeat (1 + (rnd() % 3)) @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end
    if (taken_grants < Cycles / 10 || resets < 2 || (N > 1 && max_wait < N)) begin
      $error("too little traffic: %0d grants, %0d resets, longest wait %0d", taken_grants, resets,
             max_wait);
      errors++;
    end
    $display("tb_vtm_wrr_arb N=%0d WEIGHT_W=%0d SEED=%0d: %0d taken grants, longest wait %0d", N,
             WEIGHT_W, SEED, taken_grants, max_wait);
    $display("tb_vtm_wrr_arb: %0d resets, %0d errors", resets, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_vtm_wrr_arb failed");
    end
  end

endmodule
