// vtm_pipe_reg_fv: formal properties of vtm_pipe_reg, bound into the cell for SymbiYosys
// (vtm_pipe_reg.sby). Each property is one expression. The inputs are free: the upstream need
// not follow the valid/ready rules for these to hold. count_q counts the entries accepted and
// not yet taken; data order uses one tracked entry, picked by a free input when it is accepted,
// which must leave after exactly the entries ahead of it, unchanged: no entry is lost,
// duplicated or reordered. The ready rule is the header's (in_ready_o = out_ready_i |
// ~out_valid_o), which with the count gives one transfer per cycle; c_full_rate shows it.
module vtm_pipe_reg_fv #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [WIDTH-1:0] out_data_o,
    // Internal state of the cell
    input logic             valid_q
);

  localparam int unsigned Capacity = 1;

  logic             init_q = 1'b1;
  logic             past_ok_q = 1'b0;  // the previous cycle was out of reset
  (* anyseq *)logic             track_start;
  logic             push;
  logic             pop;
  logic [      1:0] count_q;
  logic             track_active_q;
  logic             track_pos_q;  // entries ahead of the tracked one
  logic [WIDTH-1:0] track_data_q;
  logic [      2:0] streak_q;  // cycles in a row with a transfer on both sides

  assign push = in_valid_i & in_ready_o;
  assign pop  = out_valid_o & out_ready_i;

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    past_ok_q <= rst_ni;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      track_active_q <= 1'b0;
      track_pos_q    <= 1'b0;
      streak_q       <= '0;
    end else begin
      count_q <= count_q + 2'(push) - 2'(pop);
      if (!track_active_q) begin
        if (push && track_start) begin
          track_active_q <= 1'b1;
          track_data_q   <= in_data_i;
          track_pos_q    <= 1'((count_q - 2'(pop)) != '0);
        end
      end else if (pop) begin
        if (!track_pos_q) begin
          track_active_q <= 1'b0;
        end else begin
          track_pos_q <= 1'b0;
        end
      end
      if (!(push && pop)) begin
        streak_q <= '0;
      end else if (streak_q != '1) begin
        streak_q <= streak_q + 1'b1;
      end
    end
  end

  p_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Capacity);
  p_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_q != '0));
  p_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == (out_ready_i || !out_valid_o));
  p_valid_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(past_ok_q && $past(
      out_valid_o && !out_ready_i
  )) || out_valid_o);
  p_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(past_ok_q && $past(
      out_valid_o && !out_ready_i
  )) || out_data_o == $past(
      out_data_o
  ));
  p_track_pos :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !track_active_q || 2'(track_pos_q) < count_q);
  p_data_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(track_active_q && !track_pos_q) || (out_valid_o && out_data_o == track_data_q));

  // Internal state.
  p_int_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == 2'(valid_q));

  // One transfer per cycle on both sides, four cycles in a row.
  c_full_rate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) streak_q == 3'd4);

endmodule

bind vtm_pipe_reg vtm_pipe_reg_fv #(
    .WIDTH(WIDTH)
) u_vtm_pipe_reg_fv (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .valid_q    (valid_q)
);
