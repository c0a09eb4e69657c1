// vtm_kb_nc_chk: concurrent assertions on vtm_kb_nc, bound into every instance (the level
//   stages' and the last-level/LLR unit's) by dv/checkers/vtm_kb_nc_bind.sv.
// Function: the key list is strictly sorted by {PED, parent rank}; the slots of its valid
//   entries are in range and distinct; the head register equals the head's table slot; no
//   entry has two siblings in flight or a pending sibling behind an absent one, at most one
//   entry of the list has a sibling in flight and that is the entry the sibling unit writes in
//   this cycle, whose la[1] is the pending one unless it is the head (the table write relies on
//   it); the head is never announced while its next sibling's PED is pending; the merge places
//   its valid inputs on distinct positions 0 .. n-1, and the new head is list entry 1 or the
//   sibling, never a hand-over entry (the head register loads one of those two); every
//   hand-over pair is in by the last announcement (DP_l is read from the list); the count of
//   announcements stays below K; a start only when the loop is idle or announces its last path.
module vtm_kb_nc_chk
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX = 16,
    parameter int unsigned NIN   = K_MAX + 2,
    parameter int unsigned PW    = $clog2(NIN + 1),
    parameter int unsigned CW    = KCNT_W,
    parameter int unsigned NSL   = K_MAX
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   start_i,
    input vtm_kb_nc_ent_t [    K_MAX-1:0]         list_q,
    input logic           [       CW-1:0]         n_q,
    input vtm_kb_pl_t     [      NSL-1:0]         pl_q,
    input vtm_kb_pl_t                             hd_q,
    input logic                                   run_q,
    input logic                                   ho_q,
    input logic                                   ann,
    input logic                                   last,
    input logic           [      K_W-1:0]         ann_cnt_q,
    input logic           [      K_W-1:0]         k_q,
    input logic           [      NIN-1:0]         mrg_v,
    input logic           [      NIN-1:0][PW-1:0] mrg_pos,
    input logic           [       CW-1:0]         n_merged,
    input logic                                   hd_l1,
    input logic                                   wr_valid,
    input logic           [NC_SLOT_W-1:0]         wr_slot
    // verilator lint_on UNUSEDSIGNAL
);

  logic sorted;
  logic slots_ok;
  logic pend_ok;
  logic wr_ok;
  logic mrg_onehot;

  always_comb begin
    logic         [NSL-1:0] used;
    int unsigned            n_pend;
    logic                   wr_found;
    vtm_kb_srch_t           e;
    sorted   = (32'(n_q) <= K_MAX);
    slots_ok = 1'b1;
    pend_ok  = 1'b1;
    wr_ok    = 1'b1;
    used     = '0;
    n_pend   = 0;
    wr_found = 1'b0;
    e        = '0;
    for (int unsigned i = 0; i < K_MAX; i++) begin
      if ((i + 1 < K_MAX) && (i + 1 < 32'(n_q))) begin
        if (list_q[i].key >= list_q[i+1].key) begin
          sorted = 1'b0;
        end
      end
      if (i < 32'(n_q)) begin
        if (32'(list_q[i].slot) >= NSL) begin
          slots_ok = 1'b0;
        end else begin
          if (used[list_q[i].slot]) begin
            slots_ok = 1'b0;
          end
          used[list_q[i].slot] = 1'b1;
          e = (i == 0) ? hd_q.srch : pl_q[list_q[i].slot].srch;
          if ((e.la[0].st == LA_PEND) && (e.la[1].st == LA_PEND)) begin
            pend_ok = 1'b0;
          end
          if ((e.la[0].st == LA_NONE) && (e.la[1].st != LA_NONE)) begin
            pend_ok = 1'b0;
          end
          if ((e.la[0].st == LA_PEND) || (e.la[1].st == LA_PEND)) begin
            n_pend = n_pend + 1;
            if (!wr_valid || (wr_slot != list_q[i].slot)) begin
              wr_ok = 1'b0;
            end
          end
          if (wr_valid && (wr_slot == list_q[i].slot)) begin
            wr_found = 1'b1;
            if ((i != 0) && ((e.la[1].st != LA_PEND) || (e.la[0].st != LA_KNOWN))) begin
              wr_ok = 1'b0;
            end
          end
        end
      end
    end
    if (n_pend > 1) begin
      wr_ok = 1'b0;
    end
    if (wr_valid && run_q && !wr_found) begin
      wr_ok = 1'b0;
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

  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_ok)
  else $error("%m: NC loop list slots out of range or shared");

  a_head_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (n_q != '0) && (32'(list_q[0].slot) < NSL) |-> hd_q == pl_q[list_q[0].slot])
  else $error("%m: head register differs from the head's table slot");

  a_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_ok)
  else $error("%m: NC loop entry with two pending siblings or a gap");

  a_sib_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_ok)
  else $error("%m: sibling in flight not for the entry written now, or the write finds no la[1]");

  a_head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ann |-> hd_q.srch.la[0].st != LA_PEND)
  else $error("%m: announcement while the next sibling's PED is pending");

  a_merge_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ann |-> mrg_onehot)
  else $error("%m: merge positions collide or leave a gap");

  // The head register loads list entry 1 or the sibling: pair entry 0 is never the new head.
  a_head_src :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ann |-> (hd_l1 == (mrg_v[0] && (mrg_pos[0] == '0)))
      && !(mrg_v[NIN-2] && (mrg_pos[NIN-2] == '0)))
  else $error("%m: new head not list entry 1 or the sibling as the head register assumes");

  a_last_all_in :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ann && last |-> !ho_q)
  else $error("%m: last announcement before the last hand-over pair");

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> ann_cnt_q < k_q)
  else $error("%m: more announcements than K");

  a_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !run_q || ann)
  else $error("%m: start while the loop is busy");

endmodule
