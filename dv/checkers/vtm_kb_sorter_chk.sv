// vtm_kb_sorter_chk: concurrent assertions on vtm_kb_sorter, bound into every instance (the level
//   stages' and the last-level/LLR unit's) by dv/checkers/vtm_kb_sorter_bind.sv.
// Function: valid/ready rules on the first-child input; the list is never over-full and holds
//   at most K_MAX entries of the older vector; the list is strictly sorted by {PED, parent rank}
//   within each of its two vectors; the loop takes a pair only while one is offered.
module vtm_kb_sorter_chk
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX = 16,
    parameter int unsigned LEN   = K_MAX + 2,
    parameter int unsigned CW    = KCNT_W + 1
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic                  clk_i,
    input logic                  rst_ni,
    // Ports
    input logic                  in_valid_i,
    input logic                  in_ready_o,
    input vtm_kb_ent_t           in_ent_i,
    input logic                  pair_valid_o,
    input logic                  pair_take_i,
    // Internals
    input vtm_kb_ent_t [LEN-1:0] list_q,
    input logic        [ CW-1:0] n_a_q,
    input logic        [ CW-1:0] n_b_q
    // verilator lint_on UNUSEDSIGNAL
);

  vtm_hs_chk #(
      .WIDTH($bits(vtm_kb_ent_t))
  ) u_in_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .ready_i(in_ready_o),
      .data_i (in_ent_i)
  );

  // A = entries 0 .. n_a-1, B = n_a .. n_a+n_b-1, each strictly ascending.
  logic sorted;

  always_comb begin
    sorted = (32'(n_a_q) + 32'(n_b_q) <= LEN) && (32'(n_a_q) <= K_MAX);
    for (int unsigned i = 0; i + 1 < LEN; i++) begin
      if ((i + 1 < 32'(n_a_q) + 32'(n_b_q)) && (i + 1 != 32'(n_a_q))) begin
        if ({list_q[i].ped, list_q[i].rank} >= {list_q[i+1].ped, list_q[i+1].rank}) begin
          sorted = 1'b0;
        end
      end
    end
  end

  a_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sorted)
  else $error("%m: sorter list out of order or over-full");

  a_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_take_i |-> pair_valid_o)
  else $error("%m: hand-over pair taken while the sorter offers none");

endmodule
