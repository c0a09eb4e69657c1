// vtm_fifo_chk: assertions for vtm_fifo, bound by vtm_fifo_bind.sv.
// Function: no accepted push when full (at DEPTH = 1 unless the entry leaves in the same cycle),
//   no pop when empty, count within 0..DEPTH and tracking pushes and pops, flags consistent with
//   the count (ready when full and popped at DEPTH = 1: one transfer per cycle), data leaves in
//   push order (against a shadow queue), and both interfaces follow the valid/ready rules
//   (vtm_hs_chk).
// The properties of one expression are the ones that dv/formal/vtm_fifo_fv.sv proves.
module vtm_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       in_valid_i,
    input logic                       in_ready_o,
    input logic [          WIDTH-1:0] in_data_i,
    input logic                       out_valid_o,
    input logic                       out_ready_i,
    input logic [          WIDTH-1:0] out_data_o,
    input logic [$clog2(DEPTH+1)-1:0] count_o
);

  logic                    push;
  logic                    pop;
  logic        [WIDTH-1:0] shadow_q    [$];
  logic        [WIDTH-1:0] shadow_head;
  int unsigned             shadow_size;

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
  end

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= DEPTH)
  else $error("%m: count_o %0d above DEPTH", count_o);

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == DEPTH && !pop |-> !in_ready_o)
  else $error("%m: ready while full and not popped");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == 0 |-> !out_valid_o)
  else $error("%m: valid while empty");

  a_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != 0))
  else $error("%m: out_valid_o does not match count_o");

  // DEPTH >= 2: ready exactly while not full. DEPTH = 1: also while full and popped.
  a_ready_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == ((count_o != DEPTH) || ((DEPTH == 1) && pop)))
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
