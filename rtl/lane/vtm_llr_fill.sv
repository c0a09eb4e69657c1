// vtm_llr_fill: relaxed fill of the minimum-PED table (the thesis, section 3.3.4 and section
//   4.4.7, Fill MinPEDTable II; specification, step 3 of section "Last-level and LLR unit").
// Function: the vector's chosen DPs, completed to the last level, arrive two per cycle in
//   ascending (PED, DP id) order and fill a DP table of their own with the first-fill rule (of a
//   pair the first one wins), noting per flag the position of the DP that filled it. When the
//   vector's bank is complete, the two are joined: an entry empty in the bank (a bit's value
//   that the first path does not have) takes the DP table's entry, which is what applying the
//   DPs one by one to the empty entries gives; the entries filled so (relaxed_fills) and the DPs
//   that filled at least one (dp_used) go as masks to the LLR block, which counts them. The DP
//   table fills while the loop still expands, so the join costs one cycle. NT = 1: no DPs.
// Latency: the result is loaded into the LLR block the cycle after the bank is taken (when the
//   vector's DP table is complete by then and the LLR block has room).
// Throughput: one DP transfer per cycle; one vector per two cycles at the join.
// Handshakes: bank_take_i (from a flop of the unit) only while the register is free, which
//   free_next_o announces one cycle ahead; cdp valid/ready (cdp_ready_o from flops; low while
//   the DP table holds a complete vector that was not joined yet); res_load_o, a flop, loads
//   res_o into the LLR block, set only when res_ready_next_i said it has room in that cycle.
module vtm_llr_fill
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
  import vtm_llr_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // The next complete bank, in vector order: taken in this cycle; the register is free in the
    // next cycle
    input  logic          bank_take_i,
    output logic          free_next_o,
    input  vtm_llr_info_t bank_info_i,
    input  vtm_llr_tab_t  bank_tab_i,
    // Constellation of each vector with NT >= 2, in vector order (popped with its last DP)
    input  logic          dpm_valid_i,
    output logic          dpm_pop_o,
    input  vtm_mod_e      dpm_modu_i,
    // Chosen DPs of the vector, two per transfer, sorted
    input  logic          cdp_valid_i,
    output logic          cdp_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_lane_cdp_t cdp_i,             // id0 is for the bound checker
    // verilator lint_on UNUSEDSIGNAL
    // Final table and the masks of the relaxed fill: loaded into the LLR block in this cycle; the
    // LLR block can take one in the next cycle
    output logic          res_load_o,
    input  logic          res_ready_next_i,
    output vtm_llr_res_t  res_o
);

  localparam logic [NT_W-1:0] NT_ONE = 1;
  localparam logic [DP_ID_W-1:0] POS_ONE = 1;

  typedef logic [OCC_W-1:0][DP_ID_W-1:0] pos_tab_t;

  // ---------------------------------------------------------------------------------------------
  // DP table: first fill over the sorted DPs of one vector.
  // ---------------------------------------------------------------------------------------------
  logic dfirst_q;  // the next DP transfer starts a vector (the table is empty)
  logic dfull_q;  // the table holds a complete vector, not joined yet
  // verilator lint_off UNUSEDSIGNAL
  logic [VID_W-1:0] dvid_q;  // vector of the DP table, for the bound checker
  // verilator lint_on UNUSEDSIGNAL
  logic [DP_ID_W-1:0] dpos_q;  // position of the next arriving DP in the vector's order
  vtm_occ_t dfill_q;
  logic [OCC_W-1:0][PED_W-1:0] dped_q;
  pos_tab_t dpos_tab_q;
  logic cdp_fire;
  logic dp_join;  // the joined vector's DP table is released
  vtm_occ_t dfill_cur;
  logic dnew;  // this cycle's DP transfer starts a vector
  vtm_occ_t new0;
  vtm_occ_t new1;

  // The table takes the next vector's first transfer in the cycle its vector is joined.
  assign cdp_ready_o = (~dfull_q | dp_join) & dpm_valid_i;
  assign cdp_fire    = cdp_valid_i & cdp_ready_o;
  assign dpm_pop_o   = cdp_fire & cdp_i.last;
  assign dnew        = dfirst_q | dp_join;

  always_comb begin
    vtm_occ_t occ0;
    vtm_occ_t occ1;
    dfill_cur = dnew ? '0 : dfill_q;
    occ0      = cdp_i.valid[0] ? path_occ(cdp_i.path[0].sym, dpm_modu_i) : '0;
    occ1      = cdp_i.valid[1] ? path_occ(cdp_i.path[1].sym, dpm_modu_i) : '0;
    new0      = occ0 & ~dfill_cur;
    new1      = occ1 & ~dfill_cur & ~occ0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfirst_q <= 1'b1;
      dfull_q  <= 1'b0;
    end else begin
      if (cdp_fire) begin
        dfirst_q <= 1'b0;
        dfull_q  <= cdp_i.last;
      end else if (dp_join) begin
        dfirst_q <= 1'b1;
        dfull_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cdp_fire) begin
      dvid_q  <= cdp_i.vid;
      dfill_q <= dfill_cur | new0 | new1;
      dpos_q  <= (dnew ? '0 : dpos_q) + DP_ID_W'(cdp_i.valid[0]) + DP_ID_W'(cdp_i.valid[1]);
      for (int unsigned f = 0; f < OCC_W; f++) begin
        if (new0[f]) begin
          dped_q[f]     <= cdp_i.path[0].ped;
          dpos_tab_q[f] <= dnew ? '0 : dpos_q;
        end else if (new1[f]) begin
          dped_q[f]     <= cdp_i.path[1].ped;
          dpos_tab_q[f] <= (dnew ? '0 : dpos_q) + POS_ONE;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bank register and the join.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic {
    FILL_IDLE = 1'b0,
    FILL_HOLD = 1'b1   // a bank is held until its DP table is complete and the LLR block takes it
  } fill_e;

  // The bank's table and its vector.
  typedef struct packed {
    vtm_llr_info_t info;
    vtm_llr_tab_t  tab;
  } bank_t;

  fill_e state_q;
  bank_t res_q;
  logic  no_dp;
  logic  no_dp_next;
  logic  hold_next;
  logic  dfull_next;
  logic  res_load_q;
  logic  hold;  // the register holds a bank

  // The hand-over to the LLR block is a registered event (res_load_q): it reaches the enables of
  // the LLR block's input register and of the DP table, so its D input is decided one cycle
  // ahead from the next cycle's state: the register holds a bank, the DP table is complete (or
  // the vector has none), and the LLR block has room. That is the cycle a hand-over decided in
  // its own cycle from those flags would take.
  assign hold        = (state_q == FILL_HOLD);
  assign no_dp       = (res_q.info.params.nt == NT_ONE);
  assign no_dp_next  = bank_take_i ? (bank_info_i.params.nt == NT_ONE) : no_dp;
  assign hold_next   = bank_take_i | (hold & ~res_load_q);
  assign dfull_next  = cdp_fire ? cdp_i.last : (dfull_q & ~dp_join);
  assign res_load_o  = res_load_q;
  assign dp_join     = res_load_q & ~no_dp;
  // The bank is taken only into a free register, so the take (and the bank's release, which
  // starts the next vector of its NC loop) does not wait on the LLR block in the same cycle; a
  // bank complete in the cycle of a hand-over to the LLR block is taken one cycle later.
  assign free_next_o = (~hold & ~bank_take_i) | (hold & res_load_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= FILL_IDLE;
      res_load_q <= 1'b0;
    end else begin
      res_load_q <= hold_next & (no_dp_next | dfull_next) & res_ready_next_i;
      if (bank_take_i) begin
        state_q <= FILL_HOLD;
      end else if (res_load_q) begin
        state_q <= FILL_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bank_take_i) begin
      res_q.info <= bank_info_i;
      res_q.tab  <= bank_tab_i;
    end
  end

  // Join: an entry empty in the bank takes the DP table's entry of the same flag (none for
  // NT = 1). The bank's entries are those of the value that the first path does not have (its
  // own value is filled in every bit), so each bit reads the DP table's flag of that value.
  always_comb begin
    logic [QBITS-1:0] new_q;
    logic [QBITS-1:0][DP_ID_W-1:0] pos_q;
    res_o.info   = res_q.info;
    res_o.tab    = res_q.tab;
    res_o.dp_hit = '0;
    for (int unsigned q = 0; q < QBITS; q++) begin
      int unsigned f;
      f        = 2 * q + 32'(!res_q.tab.ml_bit[q]);
      new_q[q] = ~no_dp & dfill_q[f] & ~res_q.tab.filled[q];
      pos_q[q] = dpos_tab_q[f];
      if (new_q[q]) begin
        res_o.tab.filled[q] = 1'b1;
        res_o.tab.ped[q]    = dped_q[f];
      end
    end
    res_o.relax = new_q;
    for (int unsigned d = 0; d < DP_LIST_MAX; d++) begin
      for (int unsigned q = 0; q < QBITS; q++) begin
        if (new_q[q] && (pos_q[q] == DP_ID_W'(d))) begin
          res_o.dp_hit[d] = 1'b1;
        end
      end
    end
  end

endmodule
