// tb_vtm_fifo_ram: self-checking random test of vtm_fifo_ram against a queue model and vtm_fifo.
// Random pushes with random back-pressure in phases of different push and pop rates, resets
// asserted asynchronously under traffic, a phase that fills the FIFO (pushes only until it is
// full, held full, then popped empty back to back), and a phase that measures throughput with
// both sides always ready. The model is a SV queue: pushes go to the back, pops come from the
// front, a reset empties it. Checked every cycle: out_valid_o, out_data_o, count_o and
// in_ready_o against the model (ready exactly while fewer than DEPTH entries are held), and all
// four against a vtm_fifo of the same DEPTH that sees the same stimulus (cycle-for-cycle equal
// ports). The throughput phase asks one transfer per cycle; the full phase asks that the FIFO
// reached DEPTH entries and drained them at one pop per cycle.
module tb_vtm_fifo_ram #(
    parameter int unsigned DEPTH = 5,
    parameter int unsigned SEED  = 1
);

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned Cycles = 40000;
  localparam int unsigned ThroughputCycles = 400;
  localparam int unsigned FullRounds = 20;

  logic                     clk;
  logic                     rst_n;
  logic                     in_valid;
  logic                     in_ready;
  logic        [ WIDTH-1:0] in_data;
  logic                     out_valid;
  logic                     out_ready;
  logic        [ WIDTH-1:0] out_data;
  logic        [CountW-1:0] count;
  // The flop FIFO that sees the same stimulus.
  logic                     ref_in_ready;
  logic                     ref_out_valid;
  logic        [ WIDTH-1:0] ref_out_data;
  logic        [CountW-1:0] ref_count;

  logic        [ WIDTH-1:0] model_q       [$];
  int unsigned              rng_state;
  int unsigned              errors;
  int unsigned              pops;
  int unsigned              resets;
  int unsigned              push_pct;
  int unsigned              pop_pct;
  int unsigned              cycle;
  bit                       measuring;
  int unsigned              measured_pops;
  int unsigned              full_seen;
  int unsigned              drain_cycles;
  int unsigned              drain_pops;

  vtm_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  vtm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (ref_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(ref_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (ref_out_data),
      .count_o    (ref_count)
  );

  // xorshift32: the same sequence on every simulator for a given SEED.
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

  // Checks on the values before each rising edge, then the model update and the next stimulus.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if (out_valid !== (model_q.size() != 0)) begin
        $error("out_valid %b with %0d entries in the model", out_valid, model_q.size());
        errors++;
      end
      if (count !== CountW'(model_q.size())) begin
        $error("count_o %0d, model %0d", count, model_q.size());
        errors++;
      end
      if (in_ready !== (model_q.size() < DEPTH)) begin
        $error("in_ready %b with %0d of %0d entries", in_ready, model_q.size(), DEPTH);
        errors++;
      end
      if (out_valid && (model_q.size() != 0) && (out_data !== model_q[0])) begin
        $error("out_data %h, expected %h", out_data, model_q[0]);
        errors++;
      end
      if ({in_ready, out_valid, count} !== {ref_in_ready, ref_out_valid, ref_count} ||
          (out_valid && out_data !== ref_out_data)) begin
        $error("ports differ from vtm_fifo: ready %b/%b valid %b/%b count %0d/%0d data %h/%h",
               in_ready, ref_in_ready, out_valid, ref_out_valid, count, ref_count, out_data,
               ref_out_data);
        errors++;
      end
      if (model_q.size() == DEPTH) begin
        full_seen++;
      end
      if (out_valid && out_ready) begin
        void'(model_q.pop_front());
        pops++;
        if (measuring) begin
          measured_pops++;
        end
      end
      if (in_valid && in_ready) begin
        model_q.push_back(in_data);
      end
      // Valid and data are held until accepted.
      if (!in_valid || in_ready) begin
        in_valid <= chance(push_pct);
        in_data  <= WIDTH'(rnd());
      end
      out_ready <= chance(pop_pct);
    end
  end

  // Phases of push and pop rates; resets under traffic at random times between clock edges.
  initial begin
    rng_state = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    errors = 0;
    pops = 0;
    resets = 0;
    measuring = 1'b0;
    measured_pops = 0;
    full_seen = 0;
    push_pct = 50;
    pop_pct = 50;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if ((cycle % 500) == 0) begin
        push_pct = 10 + (rnd() % 91);
        pop_pct  = 10 + (rnd() % 91);
      end
      if (chance(1) && chance(20)) begin
        #2 rst_n = 1'b0;
        resets++;
        repeat (1 + (rnd() % 3)) @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end
    // Full FIFO: pushes only until full, held full, then pops only, back to back.
    for (int unsigned r = 0; r < FullRounds; r++) begin
      push_pct = 100;
      pop_pct  = 0;
      repeat (DEPTH + 5 + (rnd() % 5)) @(posedge clk);
      if (model_q.size() != DEPTH || in_ready) begin
        $error("full phase: %0d of %0d entries, in_ready %b", model_q.size(), DEPTH, in_ready);
        errors++;
      end
      push_pct = 0;
      pop_pct = 100;
      // The last push request may still be held; the pops start with the next edge.
      drain_pops = pops;
      drain_cycles = 0;
      @(posedge clk);
      while (model_q.size() != 0 && drain_cycles < 4 * DEPTH) begin
        @(posedge clk);
        drain_cycles++;
      end
      drain_pops = pops - drain_pops;
      if (model_q.size() != 0 || drain_cycles > DEPTH + 2) begin
        $error("drain: %0d entries left, %0d pops in %0d cycles", model_q.size(), drain_pops,
               drain_cycles);
        errors++;
      end
    end
    // Throughput: both sides always ready.
    push_pct = 100;
    pop_pct  = 100;
    repeat (20) @(posedge clk);
    measuring = 1'b1;
    repeat (ThroughputCycles) @(posedge clk);
    measuring = 1'b0;
    if (measured_pops != ThroughputCycles) begin
      $error("throughput: %0d pops in %0d cycles", measured_pops, ThroughputCycles);
      errors++;
    end
    if (pops < Cycles / 10 || resets < 2 || full_seen < FullRounds) begin
      $error("too little traffic: %0d pops, %0d resets, %0d cycles full", pops, resets, full_seen);
      errors++;
    end
    $display(
        "tb_vtm_fifo_ram DEPTH=%0d SEED=%0d: %0d pops, %0d resets, %0d cycles full, %0d errors",
        DEPTH, SEED, pops, resets, full_seen, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_vtm_fifo_ram failed");
    end
  end

endmodule
