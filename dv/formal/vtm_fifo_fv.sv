// vtm_fifo_fv: formal properties of vtm_fifo, bound into the cell for SymbiYosys (vtm_fifo.sby).
// Each property is one expression. The interface properties are the ones vtm_fifo_chk checks as
// concurrent SVA in simulation; data order uses one tracked entry, picked by a free input at
// push time, which must leave the FIFO after exactly the entries ahead of it. The properties on
// internal state (the output register and the buffer behind it) make the induction step hold.
module vtm_fifo_fv #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned BufDepth = (DEPTH > 1) ? DEPTH - 1 : 1,
    localparam int PtrW = (BufDepth > 1) ? $clog2(BufDepth) : 1,
    localparam int BufCountW = $clog2(BufDepth + 1),
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 in_valid_i,
    input logic                 in_ready_o,
    input logic [    WIDTH-1:0] in_data_i,
    input logic                 out_valid_o,
    input logic                 out_ready_i,
    input logic [    WIDTH-1:0] out_data_o,
    input logic [   CountW-1:0] count_o,
    // Internal state of the cell
    input logic                 head_valid_q,
    input logic [BufCountW-1:0] buf_count_q,
    input logic [     PtrW-1:0] buf_wr_ptr_q,
    input logic [     PtrW-1:0] buf_rd_ptr_q,
    input logic [    WIDTH-1:0] buf_mem_q   [BufDepth]
);

  logic                     init_q = 1'b1;
  logic                     past_ok_q = 1'b0;  // the previous cycle was out of reset
  (* anyseq *)logic                     track_start;
  logic                     track_active_q;
  logic        [ WIDTH-1:0] track_data_q;
  logic        [CountW-1:0] track_pos_q;  // entries ahead of the tracked one
  logic                     push;
  logic                     pop;
  int unsigned              track_buf_idx;
  int unsigned              wr_ptr_expect;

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
      track_active_q <= 1'b0;
      track_pos_q    <= '0;
    end else if (!track_active_q) begin
      if (push && track_start) begin
        track_active_q <= 1'b1;
        track_data_q   <= in_data_i;
        track_pos_q    <= count_o - CountW'(pop);
      end
    end else if (pop) begin
      if (track_pos_q == '0) begin
        track_active_q <= 1'b0;
      end else begin
        track_pos_q <= track_pos_q - 1'b1;
      end
    end
  end

  always_comb begin
    track_buf_idx = (int'(buf_rd_ptr_q) + int'(track_pos_q) + BufDepth - 1) % BufDepth;
    wr_ptr_expect = (int'(buf_rd_ptr_q) + int'(buf_count_q)) % BufDepth;
  end

  // Interface properties (also in dv/common/vtm_fifo_chk.sv).
  p_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= DEPTH);
  p_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(count_o == DEPTH && !pop && in_ready_o));
  p_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(count_o == 0 && out_valid_o));
  p_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (count_o != 0));
  // DEPTH = 1 also takes a push while full when its entry leaves: one transfer per cycle.
  p_ready_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready_o == ((count_o != DEPTH) || ((DEPTH == 1) && pop)));
  p_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !past_ok_q || count_o == $past(
      count_o
  ) + CountW'($past(
      push
  )) - CountW'($past(
      pop
  )));
  p_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(past_ok_q && $past(
      out_valid_o && !out_ready_i
  )) || (out_valid_o && out_data_o == $past(
      out_data_o
  )));
  p_track_pos :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !track_active_q || track_pos_q < count_o);
  p_data_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(track_active_q && track_pos_q == '0) || (out_valid_o && out_data_o == track_data_q));

  // Internal state.
  p_int_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(count_o) == int'(head_valid_q) + int'(buf_count_q));
  p_int_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_q || buf_count_q == '0);
  p_int_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_rd_ptr_q < BufDepth && buf_wr_ptr_q < BufDepth);
  p_int_ptrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(buf_wr_ptr_q) == wr_ptr_expect);
  p_int_track_buf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(track_active_q && track_pos_q != '0) || buf_mem_q[track_buf_idx] == track_data_q);

endmodule

bind vtm_fifo vtm_fifo_fv #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_vtm_fifo_fv (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_ready_o  (in_ready_o),
    .in_data_i   (in_data_i),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_data_o),
    .count_o     (count_o),
    .head_valid_q(head_valid_q),
    .buf_count_q (buf_count_q),
    .buf_wr_ptr_q(buf_wr_ptr_q),
    .buf_rd_ptr_q(buf_rd_ptr_q),
    .buf_mem_q   (buf_mem_q)
);
