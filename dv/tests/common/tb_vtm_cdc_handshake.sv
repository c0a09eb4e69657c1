// tb_vtm_cdc_handshake: self-checking random test of vtm_cdc_handshake against a queue model.
// Two unrelated clocks whose edges never coincide (even times for the source, odd times for the
// destination). The source offers random payloads at random times and holds them until taken;
// each taken payload goes to the back of the model queue, and every dst_valid_o pulse must
// carry the front entry. Both resets are asserted together under traffic and empty the model.
// At the end every taken payload must have arrived.
module tb_vtm_cdc_handshake #(
    parameter int unsigned SRC_HALF = 4,  // even
    parameter int unsigned DST_HALF = 6,  // even
    parameter int unsigned SEED     = 1
);

  localparam int unsigned WIDTH = 12;
  localparam int unsigned Cycles = 20000;

  logic                    src_clk;
  logic                    dst_clk;
  logic                    rst_n;
  logic                    src_valid;
  logic                    src_ready;
  logic        [WIDTH-1:0] src_data;
  logic                    dst_valid;
  logic        [WIDTH-1:0] dst_data;

  logic        [WIDTH-1:0] model_q   [$];
  int unsigned             rng_state;
  int unsigned             errors;
  int unsigned             delivered;
  int unsigned             resets;
  int unsigned             valid_pct;
  int unsigned             cycle;

  vtm_cdc_handshake #(
      .WIDTH(WIDTH)
  ) u_dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (rst_n),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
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
    src_clk = 1'b0;
    forever #(SRC_HALF) src_clk = ~src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #1;
    forever #(DST_HALF) dst_clk = ~dst_clk;
  end

  // Source side: offer, hold until taken, record in the model.
  always @(posedge src_clk) begin
    if (!rst_n) begin
      src_valid <= 1'b0;
    end else begin
      if (src_valid && src_ready) begin
        model_q.push_back(src_data);
      end
      if (!src_valid || src_ready) begin
        src_valid <= chance(valid_pct);
        src_data  <= WIDTH'(rnd());
      end
    end
  end

  // Destination side: every pulse carries the oldest payload not yet delivered.
  always @(posedge dst_clk) begin
    if (rst_n && dst_valid) begin
      if (model_q.size() == 0) begin
        $error("dst_valid with nothing taken");
        errors++;
      end else begin
        if (dst_data !== model_q[0]) begin
          $error("dst_data %h, expected %h", dst_data, model_q[0]);
          errors++;
        end
        void'(model_q.pop_front());
        delivered++;
      end
    end
  end

  initial begin
    rng_state = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    errors = 0;
    delivered = 0;
    resets = 0;
    valid_pct = 50;
    src_valid = 1'b0;
    src_data = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge src_clk);
    #1 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge src_clk);
      if ((cycle % 400) == 0) begin
        valid_pct = 5 + (rnd() % 96);
      end
      if (chance(1) && chance(30)) begin
        #1 rst_n = 1'b0;
        model_q.delete();
        resets++;
        repeat (3 + (rnd() % 3)) @(posedge src_clk);
        repeat (3) @(posedge dst_clk);
        #1 rst_n = 1'b1;
      end
    end
    // Drain: stop offering and let the last transfer arrive.
    valid_pct = 0;
    repeat (40) @(posedge src_clk);
    repeat (40) @(posedge dst_clk);
    if (model_q.size() != 0) begin
      $error("%0d taken payloads never arrived", model_q.size());
      errors++;
    end
    if (delivered < Cycles / 20 || resets < 2) begin
      $error("too little traffic: %0d delivered, %0d resets", delivered, resets);
      errors++;
    end
    $display("tb_vtm_cdc_handshake SRC_HALF=%0d DST_HALF=%0d SEED=%0d: %0d delivered, %0d resets",
             SRC_HALF, DST_HALF, SEED, delivered, resets);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_vtm_cdc_handshake failed");
    end
  end

endmodule
