// vtm_credit_cnt_fv: formal properties of vtm_credit_cnt, bound into the cell for SymbiYosys
// (vtm_credit_cnt.sby). Each property is one expression; they are the ones vtm_credit_cnt_chk
// checks as concurrent SVA in simulation. take_i and give_i are free: the range properties hold
// even when the user breaks the credit protocol; the count step is checked for legal use (take
// only with a credit, give only below MAX), which the checker asserts on the user side.
module vtm_credit_cnt_fv #(
    parameter int unsigned MAX = 4,
    parameter int unsigned INIT = MAX,
    localparam int CountW = $clog2(MAX + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              take_i,
    input logic              give_i,
    input logic              avail_o,
    input logic [CountW-1:0] count_o
);

  logic init_q = 1'b1;
  logic past_ok_q = 1'b0;  // the previous cycle was out of reset
  logic legal;

  assign legal = (!take_i || avail_o) && !(give_i && !take_i && count_o == CountW'(MAX));

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    past_ok_q <= rst_ni;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  p_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= MAX);
  p_avail_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail_o == (count_o != '0));
  p_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(past_ok_q && $past(
      legal
  )) || count_o == $past(
      count_o
  ) - CountW'($past(
      take_i
  )) + CountW'($past(
      give_i
  )));
  p_reset_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_ok_q || count_o == CountW'(INIT));

endmodule

bind vtm_credit_cnt vtm_credit_cnt_fv #(
    .MAX (MAX),
    .INIT(INIT)
) u_vtm_credit_cnt_fv (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .take_i (take_i),
    .give_i (give_i),
    .avail_o(avail_o),
    .count_o(count_o)
);
