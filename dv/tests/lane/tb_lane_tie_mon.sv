// tb_lane_tie_mon: testbench monitor bound into every vtm_kb_sorter of the lane
//   (tb_lane_tie_bind.sv). It observes only.
// Function: on every insertion (in_valid_i and in_ready_o) counts the entries of the same vector
//   already in the list whose PED equals the new entry's (a tie that the parent rank decides) and
//   adds them to tb_lane_pkg::sorter_ties; counts the insertions in tb_lane_pkg::sorter_inserts.
//   The entries of the new entry's vector are list[0 .. n_a-1] while the older vector is not
//   complete, else list[n_a .. n_a+n_b-1]; the list holds their keys {PED, parent rank}.
// Latency: none (monitor).
// Handshakes: observes the sorter's in valid/ready.
module tb_lane_tie_mon
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned LEN = 18,
    parameter int unsigned CW  = 6
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      in_valid_i,
    input logic                      in_ready_o,
    input vtm_kb_ent_t               in_ent_i,
    input vtm_kb_srt_ent_t [LEN-1:0] list_q,
    input logic            [ CW-1:0] n_a_q,
    input logic            [ CW-1:0] n_b_q,
    input logic                      a_done_q
);
  always @(posedge clk_i) begin
    if (rst_ni && in_valid_i && in_ready_o) begin
      int unsigned lo;
      int unsigned hi;
      lo = a_done_q ? int'(n_a_q) : 0;
      hi = a_done_q ? int'(n_a_q) + int'(n_b_q) : int'(n_a_q);
      tb_lane_pkg::sorter_inserts++;
      for (int unsigned i = 0; i < LEN; i++) begin
        if (i >= lo && i < hi && list_q[i].key.ped == in_ent_i.ped) tb_lane_pkg::sorter_ties++;
      end
    end
  end
endmodule
