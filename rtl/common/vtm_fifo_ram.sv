// vtm_fifo_ram: FIFO of DEPTH entries stored in a vtm_ram_1r1w, with a flop output stage.
// Function: a two-entry flop stage (head, the output register, and one entry behind it), then
//   the read data of a vtm_ram_1r1w (held until the next read: one entry), then the RAM's
//   DEPTH-3 entries. A push goes into the flop stage when nothing is in the RAM or its read data
//   and the stage has room in that cycle, else into the RAM; the read data moves into the stage
//   when it has room, and a read (latency 1) starts when the RAM holds an entry and its read data
//   is free or moves on in that cycle. Order is kept; the stage holds the head whenever the FIFO
//   holds an entry.
// Latency: one cycle from an accepted push to out_valid_o (through the flop stage), as vtm_fifo.
// Throughput: one push and one pop per cycle, also while the entries come from the RAM.
// Handshakes: valid/ready on both sides. out_valid_o, out_data_o, in_ready_o and count_o come
//   from flops: out_valid_o while count_o != 0, in_ready_o while count_o != DEPTH; count_o is
//   the number of stored entries, 0..DEPTH. At the ports the cell behaves as vtm_fifo of the
//   same DEPTH (DEPTH >= 2), cycle for cycle.
// Reset: pointers, counters and flags reset; the flop stage's data and the RAM have no reset.
// Parameters: WIDTH >= 1, DEPTH >= 5 (the RAM needs two entries), checked at elaboration.
module vtm_fifo_ram #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 5
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Input interface
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          WIDTH-1:0] in_data_i,
    // Output interface
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          WIDTH-1:0] out_data_o,
    // Fill level
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  // RAM entries: the FIFO's less the flop stage's two and the read data's one (at least two, the
  // RAM's minimum).
  localparam int unsigned RamDepth = (DEPTH > 4) ? DEPTH - 3 : 2;
  localparam int unsigned PtrW = $clog2(RamDepth);
  localparam int unsigned RamCountW = $clog2(RamDepth + 1);
  localparam logic [PtrW-1:0] PtrLast = PtrW'(RamDepth - 1);
  localparam logic [PtrW-1:0] PtrOne = 1;
  localparam logic [CountW-1:0] CountOne = 1;
  localparam logic [CountW-1:0] CountFull = CountW'(DEPTH);
  localparam logic [RamCountW-1:0] RamCountOne = 1;

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_fifo_ram: WIDTH must be at least 1");
  end
  if (DEPTH < 5) begin : gen_depth_check
    $error("vtm_fifo_ram: DEPTH must be at least 5 (vtm_fifo for fewer entries)");
  end

  logic                 push;
  logic                 pop;
  // Flop stage: head (output register) and the entry behind it.
  logic                 head_valid_q;
  logic                 head_valid_d;
  logic [    WIDTH-1:0] head_data_q;
  logic [    WIDTH-1:0] head_data_d;
  logic                 head_load;
  logic                 next_valid_q;
  logic                 next_valid_d;
  logic [    WIDTH-1:0] next_data_q;
  logic [    WIDTH-1:0] next_data_d;
  logic                 next_load;
  // Entries of the stage left after this cycle's pop (0..2), before the arrivals.
  logic [          1:0] stage_keep;
  // Arrivals into the stage in this cycle: the RAM's read data, then the input.
  logic                 arr_ram;  // the read data moves into the stage
  logic                 arr_in;
  logic [    WIDTH-1:0] arr0_data;
  // RAM side.
  logic                 ram_empty;
  logic                 ram_we;
  logic                 ram_re;
  logic                 rd_valid_q;  // the RAM's read data holds an entry not yet in the stage
  logic                 rd_valid_d;
  logic [    WIDTH-1:0] ram_rdata;
  logic [     PtrW-1:0] wr_ptr_q;
  logic [     PtrW-1:0] wr_ptr_d;
  logic [     PtrW-1:0] rd_ptr_q;
  logic [     PtrW-1:0] rd_ptr_d;
  logic [     PtrW-1:0] ram_waddr;
  logic [     PtrW-1:0] ram_raddr;
  logic [RamCountW-1:0] ram_count_q;
  logic [RamCountW-1:0] ram_count_d;
  // Fill level and input ready.
  logic [   CountW-1:0] count_q;
  logic [   CountW-1:0] count_d;
  logic                 in_ready_q;

  assign push      = in_valid_i & in_ready_q;
  assign pop       = head_valid_q & out_ready_i;
  assign ram_empty = (ram_count_q == '0);

  // Where the push goes, when the read data moves on and when the RAM reads. The RAM is read
  // whenever its read data is free, so while the RAM holds an entry the read data holds one too
  // (from the cycle after the first write on) and the RAM never needs more than DEPTH - 3.
  // The reset is not used as data here: in reset the counts are 0, so neither enable is high
  // unless the input pushes. Before its first reset a simulation starts the flops undefined and
  // may access the RAM; the addresses below stay inside it in every state.
  always_comb begin
    stage_keep = 2'(head_valid_q) + 2'(next_valid_q) - 2'(pop);
    arr_ram    = rd_valid_q & (stage_keep < 2'd2);
    // Into the stage: nothing older in the RAM or its read data, and room left after the pop
    // and the read data.
    arr_in     = push & ram_empty & ((stage_keep + 2'(rd_valid_q)) < 2'd2);
    ram_we     = push & ~arr_in;
    ram_re     = ~ram_empty & (~rd_valid_q | arr_ram);
    rd_valid_d = (rd_valid_q & ~arr_ram) | ram_re;
  end

  // Flop stage: the entries kept move to the front, the arrivals fill in behind them in order.
  always_comb begin
    arr0_data    = arr_ram ? ram_rdata : in_data_i;
    head_load    = 1'b0;
    head_data_d  = head_data_q;
    next_load    = 1'b0;
    next_data_d  = next_data_q;
    head_valid_d = head_valid_q;
    next_valid_d = next_valid_q;
    case (stage_keep)
      2'd2: begin
        // Full and not popped: no arrival can come (no room was offered).
      end
      2'd1: begin
        // One entry stays: the next entry moves up if the head leaves; one arrival at most.
        head_load    = pop;
        head_data_d  = next_data_q;
        next_load    = arr_ram | arr_in;
        next_data_d  = arr0_data;
        head_valid_d = 1'b1;
        next_valid_d = arr_ram | arr_in;
      end
      default: begin
        // Empty after the pop: up to two arrivals, the RAM's data first.
        head_load    = arr_ram | arr_in;
        head_data_d  = arr0_data;
        next_load    = arr_ram & arr_in;
        next_data_d  = in_data_i;
        head_valid_d = arr_ram | arr_in;
        next_valid_d = arr_ram & arr_in;
      end
    endcase
  end

  // RAM pointers and fill level; the pointers wrap at RamDepth (not a power of two in general).
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (ram_we) begin
      wr_ptr_d = (wr_ptr_q == PtrLast) ? '0 : wr_ptr_q + PtrOne;
    end
    rd_ptr_d = rd_ptr_q;
    if (ram_re) begin
      rd_ptr_d = (rd_ptr_q == PtrLast) ? '0 : rd_ptr_q + PtrOne;
    end
    ram_count_d = ram_count_q;
    if (ram_we && !ram_re) begin
      ram_count_d = ram_count_q + RamCountOne;
    end else if (!ram_we && ram_re) begin
      ram_count_d = ram_count_q - RamCountOne;
    end
  end

  // RAM addresses: the pointers lie in 0..RamDepth-1 from their reset on. Only an undefined
  // pointer before the first reset can lie above that (RamDepth not a power of two); it is
  // read as entry 0 so that no state addresses outside the RAM.
  if ((1 << PtrW) == RamDepth) begin : gen_addr_pow2
    assign ram_waddr = wr_ptr_q;
    assign ram_raddr = rd_ptr_q;
  end else begin : gen_addr_clamp
    assign ram_waddr = (wr_ptr_q > PtrLast) ? '0 : wr_ptr_q;
    assign ram_raddr = (rd_ptr_q > PtrLast) ? '0 : rd_ptr_q;
  end

  // Fill level of the whole FIFO; the input is ready while the next level is below DEPTH.
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + CountOne;
    end else if (!push && pop) begin
      count_d = count_q - CountOne;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      rd_valid_q   <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      count_q      <= '0;
      in_ready_q   <= 1'b1;
    end else begin
      head_valid_q <= head_valid_d;
      next_valid_q <= next_valid_d;
      rd_valid_q   <= rd_valid_d;
      wr_ptr_q     <= wr_ptr_d;
      rd_ptr_q     <= rd_ptr_d;
      ram_count_q  <= ram_count_d;
      count_q      <= count_d;
      in_ready_q   <= (count_d != CountFull);
    end
  end

  // Datapath registers of the stage: enables, no reset.
  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_data_q <= head_data_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_load) begin
      next_data_q <= next_data_d;
    end
  end

  vtm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(RamDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(in_data_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = head_valid_q;
  assign out_data_o  = head_data_q;
  assign count_o     = count_q;

endmodule
