// vtm_llr_bank: minimum-PED table and survivor list of one vector in the last-level unit, filled
//   beside one NC loop (the thesis, section 4.4.6, Fill MinPEDTable I).
// Function: cleared when its loop starts a vector. Step 1: the sorter hands the vector's ZF
//   paths (the first children of K_(2NT-1) at the last level) to the loop two per cycle in
//   ascending key order; the first of them with bit q = v fills flag 2q + v of the bits of
//   levels 1 .. 2NT-1 (the parent's symbols): in ascending order the first fill is the minimum,
//   so no comparison is needed. Step 2: each announced path of the last-level expansion fills
//   the still empty flags of its last-level bits (layer 0, real part), and the first K
//   announcements are the survivor list. The bank is complete with the loop's last announcement.
// Latency: done_o rises in the cycle after the loop's last announcement, and tab_o, info_o and
//   surv_o come from flops: the relaxed fill takes the bank from registers, and the loop can
//   start its next vector in the cycle of the take (free_o follows take_i).
// Throughput: one hand-over pair and one announcement per cycle.
// Handshakes: start_i only while free_o; take_i only while done_o.
module vtm_llr_bank
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
  import vtm_llr_pkg::*;
#(
    parameter int unsigned K_MAX = 16
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // The loop starts a vector
    input  logic                      start_i,
    input  vtm_llr_info_t             start_info_i,
    // Hand-over pairs of the sorter to this bank's loop (ZF paths, ascending key)
    input  logic                      ho_i,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_kb_ent_t   [      1:0] ho_pair_i,     // ped and parent path are read
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      ho_two_i,
    // Announcements of the loop (last-level expansion, ascending key)
    input  logic                      ann_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_lane_kb_t              ann_i,         // last and path are read
    // verilator lint_on UNUSEDSIGNAL
    // The relaxed fill takes the complete bank
    input  logic                      take_i,
    output logic                      free_o,
    output logic                      done_o,
    output vtm_llr_info_t             info_o,
    output vtm_llr_tab_t              tab_o,
    output vtm_path_t     [K_MAX-1:0] surv_o,        // entries at and above surv_cnt_o are stale
    output logic          [  K_W-1:0] surv_cnt_o     // survivors: min(K, announcements)
);

  localparam int unsigned CNT_W = K_W;  // announcements 0 .. 2K-1
  localparam logic [CNT_W-1:0] CNT_ONE = 1;

  typedef enum logic [1:0] {
    BANK_FREE = 2'd0,
    BANK_BUSY = 2'd1,  // the loop is expanding the bank's vector
    BANK_DONE = 2'd2   // complete, waiting for the relaxed fill
  } bank_e;

  bank_e                     state_q;
  vtm_llr_info_t             info_q;
  vtm_llr_tab_t              tab_q;
  vtm_llr_tab_t              tab_d;
  vtm_path_t     [K_MAX-1:0] surv_q;
  logic          [CNT_W-1:0] ann_cnt_q;
  logic                      ann_fire;
  logic                      ann_end;
  logic                      surv_wr;

  assign ann_fire = ann_valid_i & (state_q == BANK_BUSY);
  assign ann_end  = ann_fire & ann_i.last;
  assign surv_wr  = ann_fire & (ann_cnt_q < info_q.params.k);
  // The hand-over to the relaxed fill is decided from flops (the bank's state, the fill's and the
  // survivor queue's room), and so is the release that lets the loop start its next vector: the
  // start reaches thousands of enables (sorter, loop, table), so nothing computed in the same
  // cycle from a loop's announcement or from the LLR block may sit in front of it.
  assign done_o   = (state_q == BANK_DONE);
  assign free_o   = (state_q == BANK_FREE) | (done_o & take_i);

  // This cycle's hand-over entries and announcement. Their flags are disjoint: the ZF paths'
  // parents have no last-level symbol, an announcement sets only its last-level bits. The
  // hand-over pairs in a start cycle belong to the new vector.
  function automatic vtm_llr_tab_t fill_ho(vtm_llr_tab_t t, vtm_kb_ent_t [1:0] pair, logic two,
                                           logic [1:0] mlog);
    vtm_llr_tab_t o;
    o = tab_fill(t, path_occ(pair[0].path, mlog), pair[0].ped);
    if (two) begin
      o = tab_fill(o, path_occ(pair[1].path, mlog), pair[1].ped);
    end
    return o;
  endfunction

  always_comb begin
    vtm_llr_tab_t  t;
    vtm_path_sym_t last_sym;
    last_sym       = '0;
    last_sym[0].re = ann_i.path.sym[0].re;
    if (start_i) begin
      t        = tab_q;
      t.filled = '0;
      if (ho_i) begin
        t = fill_ho(t, ho_pair_i, ho_two_i, start_info_i.params.modu);
      end
    end else begin
      t = tab_q;
      if (ho_i) begin
        t = fill_ho(t, ho_pair_i, ho_two_i, info_q.params.modu);
      end
      if (ann_fire) begin
        t = tab_fill(t, path_occ(last_sym, info_q.params.modu), ann_i.path.ped);
      end
    end
    tab_d = t;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BANK_FREE;
    end else if (start_i) begin
      state_q <= BANK_BUSY;
    end else if (take_i) begin
      state_q <= BANK_FREE;
    end else if (ann_end) begin
      state_q <= BANK_DONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i || ho_i || ann_fire) begin
      tab_q <= tab_d;
    end
    if (start_i) begin
      info_q    <= start_info_i;
      ann_cnt_q <= '0;
    end else if (ann_fire) begin
      ann_cnt_q <= ann_cnt_q + CNT_ONE;
      for (int unsigned e = 0; e < K_MAX; e++) begin
        if (surv_wr && (ann_cnt_q == CNT_W'(e))) begin
          surv_q[e] <= ann_i.path;
        end
      end
    end
  end

  assign info_o     = info_q;
  assign tab_o      = tab_q;

  // The entries a vector did not write hold an earlier vector's paths; the count goes along and
  // the unit zeroes them once, at the survivor queue's output.
  assign surv_o     = surv_q;
  assign surv_cnt_o = (ann_cnt_q < info_q.params.k) ? ann_cnt_q : info_q.params.k;

endmodule
