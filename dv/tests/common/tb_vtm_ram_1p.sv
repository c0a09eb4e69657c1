// tb_vtm_ram_1p: self-checking random test of vtm_ram_1p against an array model.
// Random reads and writes over the whole address range, with idle cycles. The model array holds
// the last value written to each address; a read returns it one cycle later, rdata_o holds its
// value through writes and idle cycles. Reads of addresses never written are not compared.
module tb_vtm_ram_1p #(
    parameter int unsigned DEPTH = 48,
    parameter int unsigned SEED  = 1
);

  localparam int unsigned WIDTH = 20;
  localparam int AddrW = $clog2(DEPTH);
  localparam int unsigned Cycles = 30000;

  logic                    clk;
  logic                    req;
  logic                    we;
  logic        [AddrW-1:0] addr;
  logic        [WIDTH-1:0] wdata;
  logic        [WIDTH-1:0] rdata;

  logic        [WIDTH-1:0] model_mem    [DEPTH];
  bit                      model_written[DEPTH];
  logic        [WIDTH-1:0] expect_data;
  bit                      expect_valid;
  int unsigned             rng_state;
  int unsigned             errors;
  int unsigned             compares;

  vtm_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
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
    expect_valid = 1'b0;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      model_written[a] = 1'b0;
    end
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #1;
      // The access of the previous cycle has completed: rdata_o shows the last read.
      if (expect_valid) begin
        if (rdata !== expect_data) begin
          $error("rdata %h, expected %h", rdata, expect_data);
          errors++;
        end
        compares++;
      end
      req   = (rnd() % 4) != 0;
      we    = (rnd() % 2) != 0;
      addr  = AddrW'(rnd() % DEPTH);
      wdata = WIDTH'(rnd());
      if (req && we) begin
        model_mem[addr] = wdata;
        model_written[addr] = 1'b1;
      end else if (req) begin
        expect_valid = model_written[addr];
        expect_data  = model_mem[addr];
      end
    end
    if (compares < Cycles / 4) begin
      $error("too few compares: %0d", compares);
      errors++;
    end
    $display("tb_vtm_ram_1p DEPTH=%0d SEED=%0d: %0d compares", DEPTH, SEED, compares);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_vtm_ram_1p failed");
    end
  end

endmodule
