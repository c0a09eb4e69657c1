// vtm_fifo_ram_chk: assertions on the inside of vtm_fifo_ram, bound by vtm_fifo_ram_bind.sv.
// Function: the head is valid whenever the RAM's read data or the RAM holds an entry, and the
//   whole flop stage whenever the RAM holds one and its read data none (at most one such entry);
//   the RAM is written only below DEPTH-3 entries and read only when it holds one, never at the
//   address written in the same cycle; the pointers stay in range; the parts add up to count_o.
//   The port rules (push and pop against full and empty, count, flags, push order against a
//   shadow queue, valid/ready on both interfaces) are vtm_fifo_chk's, which the same bind file
//   binds into vtm_fifo_ram: the cell's ports behave as vtm_fifo's of the same DEPTH.
module vtm_fifo_ram_chk #(
    parameter int unsigned DEPTH = 5,
    localparam int unsigned RamDepth = (DEPTH > 4) ? DEPTH - 3 : 2,
    localparam int unsigned PtrW = $clog2(RamDepth),
    localparam int unsigned RamCountW = $clog2(RamDepth + 1)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [$clog2(DEPTH+1)-1:0] count_o,
    // Internal state
    input logic                       head_valid_q,
    input logic                       next_valid_q,
    input logic                       rd_valid_q,
    input logic [      RamCountW-1:0] ram_count_q,
    input logic                       ram_we,
    input logic                       ram_re,
    input logic [           PtrW-1:0] wr_ptr_q,
    input logic [           PtrW-1:0] rd_ptr_q
);

  int unsigned stage_size;

  assign stage_size = int'(head_valid_q) + int'(next_valid_q);

  // Inside: the flop stage, the RAM's read data and the RAM.
  a_stage_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> head_valid_q)
  else $error("%m: entry behind an empty head");

  a_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_valid_q || ram_count_q != 0) |-> head_valid_q)
  else $error("%m: head empty while read data %b, RAM %0d entries", rd_valid_q, ram_count_q);

  a_stage_full_ram :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ram_count_q != 0 && !rd_valid_q) |-> stage_size == 2 && ram_count_q == 1)
  else $error("%m: RAM holds %0d entries, read data none, flop stage %0d", ram_count_q, stage_size);

  a_parts_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(count_o) == stage_size + int'(rd_valid_q) + int'(ram_count_q))
  else
    $error(
        "%m: count_o %0d, stage %0d + read data %0d + RAM %0d",
        count_o,
        stage_size,
        rd_valid_q,
        ram_count_q
    );

  a_ram_write_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_we |-> ram_count_q < RamDepth)
  else $error("%m: RAM written while it holds %0d entries", ram_count_q);

  a_ram_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_re |-> ram_count_q != 0)
  else $error("%m: RAM read while empty");

  a_ram_no_same_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_we && ram_re |-> wr_ptr_q != rd_ptr_q)
  else $error("%m: RAM read of the address written in the same cycle (%0d)", rd_ptr_q);

  a_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_ptr_q < RamDepth && rd_ptr_q < RamDepth)
  else
    $error(
        "%m: RAM pointer outside 0..%0d (write %0d, read %0d)", RamDepth - 1, wr_ptr_q, rd_ptr_q
    );

endmodule
