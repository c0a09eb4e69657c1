// vtm_fifo: flop FIFO with registered outputs.
// Function: DEPTH entries; the head entry sits in an output register, the other DEPTH-1 entries in
//   a circular buffer behind it. A push into an empty FIFO (or one whose head leaves in the same
//   cycle with nothing behind it) goes straight to the output register.
// Latency: one cycle from an accepted push to out_valid_o.
// Throughput: one push and one pop per cycle at every DEPTH.
// Handshakes: valid/ready on both sides. out_valid_o, out_data_o and count_o come straight from
//   flops. For DEPTH >= 2 in_ready_o is a flop too. For DEPTH = 1 in_ready_o is
//   ~out_valid_o | out_ready_i: a full FIFO takes a push in the cycle its entry leaves, so
//   out_ready_i reaches in_ready_o through one gate (a combinational path from the output side
//   to the input side; the user's in_valid_i must not depend on in_ready_o, as valid/ready asks).
//   count_o is the number of stored entries, 0..DEPTH.
// Reset: pointers, counters and flags reset; the stored data has no reset.
module vtm_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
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

  localparam int CountW = $clog2(DEPTH + 1);
  // Entries behind the output register, at least one so that the declarations stay legal.
  localparam int unsigned BufDepth = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int PtrW = (BufDepth > 1) ? $clog2(BufDepth) : 1;
  localparam int BufCountW = $clog2(BufDepth + 1);
  localparam logic [PtrW-1:0] PtrLast = PtrW'(BufDepth - 1);
  localparam logic [CountW-1:0] CountOne = 1;
  localparam logic [BufCountW-1:0] BufCountOne = 1;
  localparam logic [PtrW-1:0] PtrOne = 1;

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_fifo: WIDTH must be at least 1");
  end
  if (DEPTH < 1) begin : gen_depth_check
    $error("vtm_fifo: DEPTH must be at least 1");
  end

  logic                 push;
  logic                 pop;
  logic                 head_load;
  logic                 head_from_buf;
  logic                 buf_push;
  logic                 buf_pop;
  logic                 buf_empty;
  logic                 head_valid_q;
  logic                 head_valid_d;
  logic [    WIDTH-1:0] head_data_q;
  logic [    WIDTH-1:0] head_data_d;
  logic [   CountW-1:0] count_q;
  logic [   CountW-1:0] count_d;
  logic                 in_ready;
  logic [BufCountW-1:0] buf_count_q;
  logic [BufCountW-1:0] buf_count_d;
  logic [     PtrW-1:0] buf_wr_ptr_q;
  logic [     PtrW-1:0] buf_wr_ptr_d;
  logic [     PtrW-1:0] buf_rd_ptr_q;
  logic [     PtrW-1:0] buf_rd_ptr_d;
  logic [    WIDTH-1:0] buf_mem_q     [BufDepth];

  assign push = in_valid_i & in_ready;
  assign pop = head_valid_q & out_ready_i;
  assign buf_empty = (buf_count_q == '0);

  // The output register takes a new entry when it is empty or being emptied: from the buffer
  // when the buffer holds one (keeps the order), else from the input.
  always_comb begin
    head_load     = (~head_valid_q | pop) & (~buf_empty | push);
    head_from_buf = ~buf_empty;
    head_valid_d  = (head_valid_q & ~pop) | head_load;
    head_data_d   = head_from_buf ? buf_mem_q[buf_rd_ptr_q] : in_data_i;
  end

  // Buffer behind the output register (unused when DEPTH = 1: the input never goes there).
  always_comb begin
    buf_pop = head_load & head_from_buf;
    buf_push = (DEPTH > 1) && push && !(head_load && !head_from_buf);
    buf_count_d = buf_count_q;
    if (buf_push && !buf_pop) begin
      buf_count_d = buf_count_q + BufCountOne;
    end else if (!buf_push && buf_pop) begin
      buf_count_d = buf_count_q - BufCountOne;
    end
    buf_wr_ptr_d = buf_wr_ptr_q;
    if (buf_push) begin
      buf_wr_ptr_d = (buf_wr_ptr_q == PtrLast) ? '0 : buf_wr_ptr_q + PtrOne;
    end
    buf_rd_ptr_d = buf_rd_ptr_q;
    if (buf_pop) begin
      buf_rd_ptr_d = (buf_rd_ptr_q == PtrLast) ? '0 : buf_rd_ptr_q + PtrOne;
    end
  end

  // Fill level.
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + CountOne;
    end else if (!push && pop) begin
      count_d = count_q - CountOne;
    end
  end

  // Input ready. DEPTH >= 2: a flop, set while the next fill level is below DEPTH. DEPTH = 1:
  // free when empty or when the entry leaves in this cycle (out_ready_i to in_ready_o through
  // one gate); the single entry is the output register, refilled in the cycle it is popped.
  if (DEPTH == 1) begin : gen_ready_d1
    assign in_ready = ~head_valid_q | out_ready_i;
  end else begin : gen_ready_reg
    localparam logic [CountW-1:0] CountFull = CountW'(DEPTH);
    logic in_ready_q;
    logic in_ready_d;

    assign in_ready_d = (count_d != CountFull);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_ready_q <= 1'b1;
      end else begin
        in_ready_q <= in_ready_d;
      end
    end

    assign in_ready = in_ready_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      count_q      <= '0;
      buf_count_q  <= '0;
      buf_wr_ptr_q <= '0;
      buf_rd_ptr_q <= '0;
    end else begin
      head_valid_q <= head_valid_d;
      count_q      <= count_d;
      buf_count_q  <= buf_count_d;
      buf_wr_ptr_q <= buf_wr_ptr_d;
      buf_rd_ptr_q <= buf_rd_ptr_d;
    end
  end

  // Datapath storage: enables, no reset.
  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_data_q <= head_data_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_push) begin
      buf_mem_q[buf_wr_ptr_q] <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready;
  assign out_valid_o = head_valid_q;
  assign out_data_o  = head_data_q;
  assign count_o     = count_q;

endmodule
