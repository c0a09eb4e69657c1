// vtm_pipe_reg_chk: assertions for vtm_pipe_reg, bound by vtm_pipe_reg_bind.sv.
// Function: data leaves in arrival order (against a shadow queue), one entry at most,
//   in_ready_o = out_ready_i | ~out_valid_o, and both interfaces follow the valid/ready rules
//   (vtm_hs_chk).
module vtm_pipe_reg_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [WIDTH-1:0] out_data_o
);

  localparam int unsigned Capacity = 1;

  logic                    push;
  logic                    pop;
  logic        [WIDTH-1:0] shadow_q    [$];
  logic        [WIDTH-1:0] shadow_head;
  int unsigned             shadow_size;

  assign push = in_valid_i & in_ready_o;
  assign pop  = out_valid_o & out_ready_i;

  // Shadow queue: the entries the cell must hold, in arrival order.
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

  a_capacity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_size <= Capacity)
  else $error("%m: %0d entries held", shadow_size);

  a_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == (out_ready_i || !out_valid_o))
  else $error("%m: in_ready_o breaks the ready rule");

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (shadow_size != 0))
  else $error("%m: out_valid_o does not match the entries held");

  a_data_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_data_o == shadow_head)
  else $error("%m: out_data_o %0h, expected %0h", out_data_o, shadow_head);

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_ready_o))
  else $error("%m: in_ready_o is X out of reset");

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
