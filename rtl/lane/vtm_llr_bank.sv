// vtm_llr_bank: minimum-PED table and survivor list of one vector in the last-level unit, filled
//   beside one NC loop (the thesis, section 4.4.6, Fill MinPEDTable I).
// Function: cleared when its loop starts a vector. Step 1: the sorter hands the vector's ZF
//   paths (the first children of K_(2NT-1) at the last level) to the loop two per cycle in
//   ascending key order; the first of them with bit q = v fills flag 2q + v of the bits of
//   levels 1 .. 2NT-1 (in ascending order the first fill is the minimum: no comparison). The
//   pairs' flags are registered first and fill the table one cycle later, from flops. Step 2:
//   each announced path fills the still empty flags of its last-level bits (layer 0, real
//   part), and the first K announcements are the survivor list.
// Latency: done_o rises in the cycle after the loop's last announcement (the last pair's fill
//   is in by then: it is taken at least one announcement before the last); tab_o, info_o and
//   surv_o come from flops. free_o follows take_i; done_next_o and free_next_o are the two
//   flags of the next cycle, for the unit's registered take and start.
// Throughput: one hand-over pair and one announcement per cycle.
// Handshakes: start_i only while free_o; take_i only while done_o; take_next_i only while
//   done_next_o.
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
    // The loop starts a vector (from a flop of the unit)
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
    // The relaxed fill takes the complete bank (take_i from a flop; take_next_i is its D input)
    input  logic                      take_i,
    input  logic                      take_next_i,
    output logic                      free_o,
    output logic                      free_next_o,
    output logic                      done_o,
    output logic                      done_next_o,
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

  bank_e                                state_q;
  vtm_llr_info_t                        info_q;
  vtm_occ_t                             filled_q;
  logic          [OCC_W-1:0][PED_W-1:0] ped_q;
  vtm_path_t     [K_MAX-1:0]            surv_q;
  logic          [CNT_W-1:0]            ann_cnt_q;
  logic                                 ann_fire;
  logic                                 ann_end;
  logic                                 surv_wr;
  // The hand-over pair of the previous cycle: its flags (the second entry's only when it
  // belongs to the vector) and PEDs.
  logic                                 hor_valid_q;
  vtm_occ_t      [      1:0]            hor_occ_q;
  logic          [      1:0][PED_W-1:0] hor_ped_q;
  vtm_occ_t                             ann_occ;
  vtm_occ_t                             wr;
  logic          [OCC_W-1:0][PED_W-1:0] wr_ped;

  assign ann_fire    = ann_valid_i & (state_q == BANK_BUSY);
  assign ann_end     = ann_fire & ann_i.last;
  assign surv_wr     = ann_fire & (ann_cnt_q < info_q.params.k);
  // The hand-over to the relaxed fill and the loop's start are registered in the unit; these
  // flags (from the bank's state, this cycle's take and announcement) are their D inputs only.
  assign done_o      = (state_q == BANK_DONE);
  assign free_o      = (state_q == BANK_FREE) | (done_o & take_i);
  assign done_next_o = (done_o & ~take_i) | ann_end;
  assign free_next_o = (free_o & ~start_i) | take_next_i;

  // The pair's flags are taken in the cycle of the hand-over and fill the table in the next one,
  // so the loop's take (an announcement of this cycle) reaches only these registers and not the
  // table's enables. The pairs in a start cycle belong to the new vector.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hor_valid_q <= 1'b0;
    end else begin
      hor_valid_q <= ho_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ho_i) begin
      hor_occ_q[0] <= path_occ(
          ho_pair_i[0].path, start_i ? start_info_i.params.modu : info_q.params.modu
      );
      hor_occ_q[1] <= ho_two_i ? path_occ(
          ho_pair_i[1].path, start_i ? start_info_i.params.modu : info_q.params.modu
      ) : '0;
      hor_ped_q[0] <= ho_pair_i[0].ped;
      hor_ped_q[1] <= ho_pair_i[1].ped;
    end
  end

  // Fills: the registered pair (the first entry wins a flag both have) and the announcement.
  // Their flags are disjoint: the ZF paths' parents have no last-level symbol, an announcement
  // sets only its last-level bits.
  always_comb begin
    vtm_path_sym_t last_sym;
    last_sym       = '0;
    last_sym[0].re = ann_i.path.sym[0].re;
    ann_occ        = ann_fire ? path_occ(last_sym, info_q.params.modu) : '0;
    for (int unsigned f = 0; f < OCC_W; f++) begin
      wr[f]     = 1'b0;
      wr_ped[f] = ann_i.path.ped;
      if (hor_valid_q && hor_occ_q[0][f]) begin
        wr[f]     = 1'b1;
        wr_ped[f] = hor_ped_q[0];
      end else if (hor_valid_q && hor_occ_q[1][f]) begin
        wr[f]     = 1'b1;
        wr_ped[f] = hor_ped_q[1];
      end else if (ann_occ[f]) begin
        wr[f] = 1'b1;
      end
      wr[f] = wr[f] & ~filled_q[f];
    end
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

  // One enable per flag: a start clears the flags, a fill sets one and stores its PED.
  always_ff @(posedge clk_i) begin
    for (int unsigned f = 0; f < OCC_W; f++) begin
      if (start_i) begin
        filled_q[f] <= 1'b0;
      end else if (wr[f]) begin
        filled_q[f] <= 1'b1;
        ped_q[f]    <= wr_ped[f];
      end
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

  assign info_o       = info_q;
  assign tab_o.filled = filled_q;
  assign tab_o.ped    = ped_q;

  // The entries a vector did not write hold an earlier vector's paths; the count goes along and
  // the unit zeroes them once, at the survivor queue's output.
  assign surv_o       = surv_q;
  assign surv_cnt_o   = (ann_cnt_q < info_q.params.k) ? ann_cnt_q : info_q.params.k;

endmodule
