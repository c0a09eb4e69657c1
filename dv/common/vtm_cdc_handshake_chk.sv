// vtm_cdc_handshake_chk: assertions for vtm_cdc_handshake, bound by vtm_cdc_handshake_bind.sv.
// Function: the source interface follows the valid/ready rules, a taken transfer makes the source
//   busy, every taken transfer arrives exactly once as a one-cycle dst_valid_o pulse with the
//   taken payload. The source-side counter and payload copy are read in the destination domain
//   only while they are stable (a new take waits for the acknowledge).
module vtm_cdc_handshake_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             src_clk_i,
    input logic             src_rst_ni,
    input logic             src_valid_i,
    input logic             src_ready_o,
    input logic [WIDTH-1:0] src_data_i,
    input logic             dst_clk_i,
    input logic             dst_rst_ni,
    input logic             dst_valid_o,
    input logic [WIDTH-1:0] dst_data_o
);

  logic                    src_take;
  logic                    both_rst_n;
  int unsigned             src_taken_q;
  int unsigned             dst_seen_q;
  logic        [WIDTH-1:0] src_sent_q;

  assign src_take   = src_valid_i & src_ready_o;
  assign both_rst_n = src_rst_ni & dst_rst_ni;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_taken_q <= 0;
    end else if (src_take) begin
      src_taken_q <= src_taken_q + 1;
      src_sent_q  <= src_data_i;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_seen_q <= 0;
    end else if (dst_valid_o) begin
      dst_seen_q <= dst_seen_q + 1;
    end
  end

  a_src_busy :
  assert property (@(posedge src_clk_i) disable iff (!both_rst_n) src_take |=> !src_ready_o)
  else $error("%m: source ready again right after a take");

  a_dst_pulse :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n) dst_valid_o |=> !dst_valid_o)
  else $error("%m: dst_valid_o longer than one cycle");

  a_dst_once :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n)
    dst_valid_o |-> src_taken_q == dst_seen_q + 1)
  else $error("%m: delivery %0d does not match take %0d", dst_seen_q + 1, src_taken_q);

  a_dst_data :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n)
    dst_valid_o |-> dst_data_o == src_sent_q)
  else $error("%m: dst_data_o %0h, taken %0h", dst_data_o, src_sent_q);

  a_known :
  assert property (@(posedge src_clk_i) disable iff (!both_rst_n) !$isunknown(src_ready_o))
  else $error("%m: src_ready_o is X out of reset");

  a_dst_known :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n) !$isunknown(dst_valid_o))
  else $error("%m: dst_valid_o is X out of reset");

  vtm_hs_chk #(
      .WIDTH(WIDTH)
  ) u_src_hs_chk (
      .clk_i  (src_clk_i),
      .rst_ni (src_rst_ni),
      .valid_i(src_valid_i),
      .ready_i(src_ready_o),
      .data_i (src_data_i)
  );

endmodule
