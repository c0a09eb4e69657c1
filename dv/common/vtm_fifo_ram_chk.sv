// vtm_fifo_ram_chk: assertions for vtm_fifo_ram, bound by vtm_fifo_ram_bind.sv.
// Function: at the ports, as vtm_fifo_chk: no accepted push when full, no pop when empty, count
//   within 0..DEPTH and tracking pushes and pops, out_valid_o exactly while count_o != 0 and
//   in_ready_o exactly while count_o != DEPTH, data leaves in push order (against a shadow
//   queue), both interfaces follow the valid/ready rules (vtm_hs_chk). Inside: the head is
//   valid whenever the RAM's read data or the RAM holds an entry, and the whole flop stage
//   whenever the RAM holds one and its read data none (at most one such entry); the RAM is
//   written only below DEPTH-3 entries and read only when it holds one, never at the address
//   written in the same cycle; the pointers stay in range; the parts add up to count_o.
module vtm_fifo_ram_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 5,
    localparam int unsigned RamDepth = (DEPTH > 4) ? DEPTH - 3 : 2,
    localparam int unsigned PtrW = $clog2(RamDepth),
    localparam int unsigned RamCountW = $clog2(RamDepth + 1)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       in_valid_i,
    input logic                       in_ready_o,
    input logic [          WIDTH-1:0] in_data_i,
    input logic                       out_valid_o,
    input logic                       out_ready_i,
    input logic [          WIDTH-1:0] out_data_o,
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

  logic                    push;
  logic                    pop;
  logic        [WIDTH-1:0] shadow_q    [$];
  logic        [WIDTH-1:0] shadow_head;
  int unsigned             shadow_size;
  int unsigned             stage_size;

  assign push = in_valid_i & in_ready_o;
  assign pop  = out_valid_o & out_ready_i;

  // Shadow queue: the entries the FIFO must hold, in push order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q.delete();
    end else begin
      if (pop && (shadow_q.size() != 0)) begin
        void'(shadow_q.pop_front());
      end
      if (push) begin
        shadow_q.push_back(in_data_i);
      end
    end
  end

  always_comb begin
    shadow_size = shadow_q.size();
    shadow_head = (shadow_size != 0) ? shadow_q[0] : '0;
    stage_size  = int'(head_valid_q) + int'(next_valid_q);
  end

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= DEPTH)
  else $error("%m: count_o %0d above DEPTH", count_o);

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == DEPTH |-> !in_ready_o)
  else $error("%m: ready while full");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == 0 |-> !out_valid_o)
  else $error("%m: valid while empty");

  a_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != 0))
  else $error("%m: out_valid_o does not match count_o");

  a_ready_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == (count_o != DEPTH))
  else $error("%m: in_ready_o does not match count_o");

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> count_o == $past(
      count_o
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("%m: count_o does not follow pushes and pops");

  a_count_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == shadow_size)
  else $error("%m: count_o %0d, entries pushed and not popped %0d", count_o, shadow_size);

  a_data_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_data_o == shadow_head)
  else $error("%m: out_data_o %0h, expected %0h", out_data_o, shadow_head);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_ready_o, count_o}))
  else $error("%m: in_ready_o or count_o is X out of reset");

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

  vtm_hs_chk #(
      .WIDTH(WIDTH)
  ) u_in_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .ready_i(in_ready_o),
      .data_i (in_data_i)
  );

  vtm_hs_chk #(
      .WIDTH(WIDTH)
  ) u_out_hs_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(out_valid_o),
      .ready_i(out_ready_i),
      .data_i (out_data_o)
  );

endmodule
