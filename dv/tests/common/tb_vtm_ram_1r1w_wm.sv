// tb_vtm_ram_1r1w_wm: self-checking random test of vtm_ram_1r1w_wm against a per-bit array model.
// Random writes with random bit masks (whole lanes of 8 bits, single bits, all ones) and reads in
// the same cycles, often to the same address. The model holds, per bit, the last value written
// before the current cycle, so a read in the cycle of a write to its address expects the old
// word, and a masked-out bit keeps its older value; rdata_o holds its value until the next read.
// Bits never written are not compared (the RAM has no reset).
module tb_vtm_ram_1r1w_wm #(
    parameter int unsigned DEPTH = 48,
    parameter int unsigned SEED  = 1
);

  localparam int unsigned WIDTH = 40;
  localparam int AddrW = $clog2(DEPTH);
  localparam int unsigned Cycles = 30000;

  logic                    clk;
  logic                    we;
  logic        [AddrW-1:0] waddr;
  logic        [WIDTH-1:0] wmask;
  logic        [WIDTH-1:0] wdata;
  logic                    re;
  logic        [AddrW-1:0] raddr;
  logic        [WIDTH-1:0] rdata;

  logic        [WIDTH-1:0] model_mem    [DEPTH];
  logic        [WIDTH-1:0] model_written[DEPTH];
  logic        [WIDTH-1:0] expect_data;
  logic        [WIDTH-1:0] expect_bits;
  int unsigned             rng_state;
  int unsigned             errors;
  int unsigned             compares;
  int unsigned             kept_bits;

  vtm_ram_1r1w_wm #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wmask_i(wmask),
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

  // A mask of whole 8-bit lanes, of random single bits, or all ones.
  function automatic logic [WIDTH-1:0] rnd_mask();
    logic [WIDTH-1:0] m;
    m = '0;
    case (rnd() % 3)
      0: begin
        for (int unsigned l = 0; l < WIDTH / 8; l++) begin
          if ((rnd() % 2) != 0) m[l*8+:8] = 8'hff;
        end
      end
      1: begin
        for (int unsigned i = 0; i < WIDTH; i++) begin
          if ((rnd() % 4) == 0) m[i] = 1'b1;
        end
      end
      default: m = '1;
    endcase
    return m;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rng_state = 32'h1234_5678 ^ (SEED * 32'h9E37_79B9);
    errors = 0;
    compares = 0;
    kept_bits = 0;
    expect_bits = '0;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      model_written[a] = '0;
      model_mem[a] = '0;
    end
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '0;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #1;
      if (expect_bits != '0) begin
        if ((rdata & expect_bits) !== (expect_data & expect_bits)) begin
          $error("rdata %h, expected %h in bits %h", rdata, expect_data, expect_bits);
          errors++;
        end
        compares++;
      end
      we    = (rnd() % 3) != 0;
      re    = (rnd() % 3) != 0;
      waddr = AddrW'(rnd() % DEPTH);
      raddr = ((rnd() % 4) == 0) ? waddr : AddrW'(rnd() % DEPTH);
      wdata = WIDTH'({rnd(), rnd()});
      wmask = rnd_mask();
      // Read first: the read sees the contents before this cycle's write.
      if (re) begin
        expect_bits = model_written[raddr];
        expect_data = model_mem[raddr];
      end
      if (we) begin
        // Bits written before and masked out now must keep their value.
        kept_bits += $countones(model_written[waddr] & ~wmask);
        model_mem[waddr] = (model_mem[waddr] & ~wmask) | (wdata & wmask);
        model_written[waddr] = model_written[waddr] | wmask;
      end
    end
    if (compares < Cycles / 4 || kept_bits < 1000) begin
      $error("too few compares: %0d, kept bits %0d", compares, kept_bits);
      errors++;
    end
    $display("tb_vtm_ram_1r1w_wm DEPTH=%0d SEED=%0d: %0d compares, %0d masked-out written bits",
             DEPTH, SEED, compares, kept_bits);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_vtm_ram_1r1w_wm failed");
    end
  end

endmodule
