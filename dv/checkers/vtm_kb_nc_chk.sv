// vtm_kb_nc_chk: concurrent assertions on vtm_kb_nc, bound into every instance (the level
//   stages' and the last-level/LLR unit's) by dv/checkers/vtm_kb_nc_bind.sv.
// Function: the list is strictly sorted by {PED, parent rank}; no entry has two siblings in
//   flight or a pending sibling behind an absent one; the head is never announced while its next
//   sibling's PED is pending; the merge places its valid inputs on distinct positions
//   0 .. n-1; the count of announcements stays below K; a start only when the loop is idle or
//   announces its last path.
module vtm_kb_nc_chk
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX = 16,
    parameter int unsigned NIN   = K_MAX + 2,
    parameter int unsigned PW    = $clog2(NIN + 1),
    parameter int unsigned CW    = KCNT_W
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            start_i,
    input vtm_kb_ent_t [K_MAX-1:0]         list_q,
    input logic        [   CW-1:0]         n_q,
    input logic                            run_q,
    input logic                            ann,
    input logic        [  K_W-1:0]         ann_cnt_q,
    input logic        [  K_W-1:0]         k_q,
    input logic        [  NIN-1:0]         mrg_v,
    input logic        [  NIN-1:0][PW-1:0] mrg_pos,
    input logic        [   CW-1:0]         n_merged
    // verilator lint_on UNUSEDSIGNAL
);

  logic sorted;
  logic pend_ok;
  logic mrg_onehot;

  always_comb begin
    sorted  = (32'(n_q) <= K_MAX);
    pend_ok = 1'b1;
    for (int unsigned i = 0; i < K_MAX; i++) begin
      if ((i + 1 < K_MAX) && (i + 1 < 32'(n_q))) begin
        if ({list_q[i].ped, list_q[i].rank} >= {list_q[i+1].ped, list_q[i+1].rank}) begin
          sorted = 1'b0;
        end
      end
      if (i < 32'(n_q)) begin
        if ((list_q[i].la[0].st == LA_PEND) && (list_q[i].la[1].st == LA_PEND)) begin
          pend_ok = 1'b0;
        end
        if ((list_q[i].la[0].st == LA_NONE) && (list_q[i].la[1].st != LA_NONE)) begin
          pend_ok = 1'b0;
        end
      end
    end
  end

  // Every valid merge input on its own position, the positions exactly 0 .. n_merged-1.
  always_comb begin
    logic [NIN-1:0] hit;
    mrg_onehot = 1'b1;
    hit = '0;
    for (int unsigned x = 0; x < NIN; x++) begin
      if (mrg_v[x]) begin
        if (mrg_pos[x] >= PW'(n_merged)) begin
          mrg_onehot = 1'b0;
        end else if (hit[mrg_pos[x]]) begin
          mrg_onehot = 1'b0;
        end else begin
          hit[mrg_pos[x]] = 1'b1;
        end
      end
    end
  end

  a_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sorted)
  else $error("%m: NC loop list out of order");

  a_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_ok)
  else $error("%m: NC loop entry with two pending siblings or a gap");

  a_head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ann |-> list_q[0].la[0].st != LA_PEND)
  else $error("%m: announcement while the next sibling's PED is pending");

  a_merge_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ann |-> mrg_onehot)
  else $error("%m: merge positions collide or leave a gap");

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> ann_cnt_q < k_q)
  else $error("%m: more announcements than K");

  a_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !run_q || ann)
  else $error("%m: start while the loop is busy");

endmodule
