// tb_vtm_ram_1r1w: self-checking random test of vtm_ram_1r1w against an array model.
// Random writes and reads in the same cycles, often to the same address. The model array holds
// the last value written to each address before the current cycle, so a read in the cycle of a
// write to its address expects the old data; rdata_o holds its value until the next read.
// Reads of addresses never written are not compared.
module tb_vtm_ram_1r1w #(
    parameter int unsigned DEPTH = 40,
    parameter int unsigned SEED  = 1
);

  localparam int unsigned WIDTH = 20;
  localparam int AddrW = $clog2(DEPTH);
  localparam int unsigned Cycles = 30000;

  logic                    clk;
  logic                    we;
  logic        [AddrW-1:0] waddr;
  logic        [WIDTH-1:0] wdata;
  logic                    re;
  logic        [AddrW-1:0] raddr;
  logic        [WIDTH-1:0] rdata;

  logic        [WIDTH-1:0] model_mem    [DEPTH];
  bit                      model_written[DEPTH];
  logic        [WIDTH-1:0] expect_data;
  bit                      expect_valid;
  int unsigned             rng_state;
  int unsigned             errors;
  int unsigned             compares;
  int unsigned             collisions;

  vtm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rng_state = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    errors = 0;
    compares = 0;
    collisions = 0;
    expect_valid = 1'b0;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      model_written[a] = 1'b0;
    end
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #1;
      if (expect_valid) begin
        if (rdata !== expect_data) begin
          $error("rdata %h, expected %h", rdata, expect_data);
          errors++;
        end
        compares++;
      end
      we    = (rnd() % 3) != 0;
      re    = (rnd() % 3) != 0;
      waddr = AddrW'(rnd() % DEPTH);
      raddr = ((rnd() % 4) == 0) ? waddr : AddrW'(rnd() % DEPTH);
      wdata = WIDTH'(rnd());
      // Read first: the read sees the contents before this cycle's write.
      if (re) begin
        expect_valid = model_written[raddr];
        expect_data  = model_mem[raddr];
        if (we && raddr == waddr && model_written[raddr]) begin
          collisions++;
        end
      end
      if (we) begin
        model_mem[waddr] = wdata;
        model_written[waddr] = 1'b1;
      end
    end
    if (compares < Cycles / 4 || collisions < 100) begin
      $error("too few compares: %0d, collisions %0d", compares, collisions);
      errors++;
    end
    $display("tb_vtm_ram_1r1w DEPTH=%0d SEED=%0d: %0d compares, %0d read-during-write", DEPTH,
             SEED, compares, collisions);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_vtm_ram_1r1w failed");
    end
  end

endmodule
