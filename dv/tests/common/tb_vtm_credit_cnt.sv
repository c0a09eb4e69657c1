// tb_vtm_credit_cnt: self-checking random test of vtm_credit_cnt against a counter model.
// A consumer takes a credit only when the model has one left; returns come back at random times,
// never more than the credits out, so the count sweeps 0..MAX. Resets hit under traffic and
// restore INIT credits (the outstanding returns are dropped with them). Checked every cycle:
// count_o and avail_o against the model.
module tb_vtm_credit_cnt #(
    parameter int unsigned MAX  = 4,
    parameter int unsigned INIT = MAX,
    parameter int unsigned SEED = 1
);

  localparam int CountW = $clog2(MAX + 1);
  localparam int unsigned Cycles = 40000;

  logic                     clk;
  logic                     rst_n;
  logic                     take;
  logic                     give;
  logic                     avail;
  logic        [CountW-1:0] count;

  int unsigned              rng_state;
  int unsigned              errors;
  int unsigned              takes;
  int unsigned              resets;
  int unsigned              model_count;
  int unsigned              credits_out;  // taken and not yet given back
  int unsigned              take_pct;
  int unsigned              give_pct;
  int unsigned              cycle;
  bit                       seen_zero;
  bit                       seen_max;

  vtm_credit_cnt #(
      .MAX (MAX),
      .INIT(INIT)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .take_i (take),
      .give_i (give),
      .avail_o(avail),
      .count_o(count)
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    bit take_next;
    bit give_next;
    if (!rst_n) begin
      model_count = INIT;
      credits_out = MAX - INIT;
      take <= 1'b0;
      give <= 1'b0;
    end else begin
      if (count !== CountW'(model_count) || avail !== (model_count != 0)) begin
        $error("count %0d avail %b, model %0d", count, avail, model_count);
        errors++;
      end
      seen_zero |= (model_count == 0);
      seen_max |= (model_count == MAX);
      if (take) begin
        model_count--;
        credits_out++;
        takes++;
      end
      if (give) begin
        model_count++;
        credits_out--;
      end
      // Next cycle: take only with a credit left after this cycle, give only a credit that is out.
      take_next = (model_count != 0) && chance(take_pct);
      give_next = (credits_out != 0) && chance(give_pct);
      take <= take_next;
      give <= give_next;
    end
  end

  initial begin
    rng_state = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    errors = 0;
    takes = 0;
    resets = 0;
    seen_zero = 1'b0;
    seen_max = 1'b0;
    take_pct = 50;
    give_pct = 50;
    take = 1'b0;
    give = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if ((cycle % 300) == 0) begin
        take_pct = 5 + (rnd() % 96);
        give_pct = 5 + (rnd() % 96);
      end
      if (chance(1) && chance(20)) begin
        #2 rst_n = 1'b0;
        resets++;
        repeat (1 + (rnd() % 3)) @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end
    if (takes < Cycles / 10 || resets < 2 || !seen_zero || !seen_max) begin
      $error("too little traffic: %0d takes, %0d resets, zero %b, max %b", takes, resets,
             seen_zero, seen_max);
      errors++;
    end
    $display("tb_vtm_credit_cnt MAX=%0d INIT=%0d SEED=%0d: %0d takes, %0d resets, %0d errors", MAX,
             INIT, SEED, takes, resets, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_vtm_credit_cnt failed");
    end
  end

endmodule
