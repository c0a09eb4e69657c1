// vtm_llr_bank: minimum-PED table and survivor list of one vector in the last-level unit, filled
//   beside one NC loop (the thesis, section 4.4.6, Fill MinPEDTable I).
// Function: cleared when its loop starts a vector. Step 1: the sorter hands the vector's ZF
//   paths (the first children of K_(2NT-1) at the last level) to the loop two per cycle in
//   ascending key order; the first of them with bit q = v fills flag 2q + v of the bits of
//   levels 1 .. 2NT-1 (in ascending order the first fill is the minimum: no comparison). The
//   first ZF path is also the first announcement, so it fills one value of every bit: the table
//   (vtm_llr_pkg) keeps it once, taken at the start, and per bit the other value's entry. The
//   pairs' flags are registered and fill the table one cycle later. Step 2: each announced path
//   fills the still empty entries of its last-level bits (layer 0, real part), and the first K
//   announcements are the survivor list.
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
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // The loop starts a vector (from a flop of the unit)
    input  logic                       start_i,
    input  vtm_llr_info_t              start_info_i,
    // Hand-over pairs of the sorter to this bank's loop (ZF paths, ascending key)
    input  logic                       ho_i,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_kb_ent_t    [      1:0] ho_pair_i,     // ped and parent path are read
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       ho_two_i,
    // Announcements of the loop (last-level expansion, ascending key)
    input  logic                       ann_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_lane_kb_t               ann_i,         // last and path are read
    // verilator lint_on UNUSEDSIGNAL
    // The relaxed fill takes the complete bank (take_i from a flop; take_next_i is its D input)
    input  logic                       take_i,
    input  logic                       take_next_i,
    output logic                       free_o,
    output logic                       free_next_o,
    output logic                       done_o,
    output logic                       done_next_o,
    output vtm_llr_info_t              info_o,
    output vtm_llr_tab_t               tab_o,
    output vtm_llr_spath_t [K_MAX-1:0] surv_o,        // entries at and above surv_cnt_o are stale
    output logic           [  K_W-1:0] surv_cnt_o     // survivors: min(K, announcements)
);

  localparam int unsigned CNT_W = K_W;  // announcements 0 .. 2K-1
  localparam logic [CNT_W-1:0] CNT_ONE = 1;

  typedef enum logic [1:0] {
    BANK_FREE = 2'd0,
    BANK_BUSY = 2'd1,  // the loop is expanding the bank's vector
    BANK_DONE = 2'd2   // complete, waiting for the relaxed fill
  } bank_e;

  bank_e                                 state_q;
  vtm_llr_info_t                         info_q;
  logic           [PED_W-1:0]            ml_ped_q;
  logic           [QBITS-1:0]            ml_bit_q;
  logic           [QBITS-1:0]            filled_q;
  logic           [QBITS-1:0][PED_W-1:0] ped_q;
  vtm_llr_spath_t [K_MAX-1:0]            surv_q;
  logic           [CNT_W-1:0]            ann_cnt_q;
  logic                                  ann_fire;
  logic                                  ann_end;
  logic                                  surv_wr;
  // The hand-over pair of the previous cycle: per entry the bits whose value differs from the
  // first path's (none for the second entry when it is not the vector's) and the PED.
  logic                                  hor_valid_q;
  logic           [QBITS-1:0]            ml_bit_now;
  logic           [      1:0][QBITS-1:0] hor_other_d;
  logic           [      1:0][QBITS-1:0] hor_other_q;
  logic           [      1:0][PED_W-1:0] hor_ped_q;
  logic           [QBITS-1:0]            ann_other;
  logic           [QBITS-1:0]            wr;
  logic           [QBITS-1:0][PED_W-1:0] wr_ped;

  assign ann_fire    = ann_valid_i & (state_q == BANK_BUSY);
  assign ann_end     = ann_fire & ann_i.last;
  assign surv_wr     = ann_fire & (ann_cnt_q < info_q.params.k);
  // The hand-over to the relaxed fill and the loop's start are registered in the unit; these
  // flags (from the bank's state, this cycle's take and announcement) are their D inputs only.
  assign done_o      = (state_q == BANK_DONE);
  assign free_o      = (state_q == BANK_FREE) | (done_o & take_i);
  assign done_next_o = (done_o & ~take_i) | ann_end;
  assign free_next_o = (free_o & ~start_i) | take_next_i;

  // The symbols of a hand-over entry's path at the last level: its parent's and its own.
  function automatic vtm_path_sym_t first_path(vtm_path_sym_t par, vtm_sym_t sym);
    vtm_path_sym_t p;
    p       = par;
    p[0].re = sym;
    return p;
  endfunction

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

  // The first path's bit values for this cycle's pair: those of the pair's head at a start (the
  // first path itself), else the table's.
  always_comb begin
    logic [1:0] modu;
    modu = start_i ? start_info_i.params.modu : info_q.params.modu;
    ml_bit_now = start_i ?
        occ_bits(path_occ(first_path(ho_pair_i[0].path, ho_pair_i[0].sym), modu)) : ml_bit_q;
    for (int unsigned k = 0; k < 2; k++) begin
      hor_other_d[k] = occ_other(path_occ(ho_pair_i[k].path, modu), ml_bit_now);
    end
    if (!ho_two_i) begin
      hor_other_d[1] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ho_i) begin
      hor_other_q <= hor_other_d;
      hor_ped_q   <= {ho_pair_i[1].ped, ho_pair_i[0].ped};
    end
  end

  // Fills of the other value's entries: the registered pair (the first entry wins a bit both
  // have) and the announcement. Their bits are disjoint: the ZF paths' parents have no
  // last-level symbol, an announcement sets only its last-level bits. The first path's own
  // flags select no entry, so its pair and its announcement fill nothing.
  always_comb begin
    vtm_path_sym_t last_sym;
    last_sym       = '0;
    last_sym[0].re = ann_i.path.sym[0].re;
    ann_other      = ann_fire ? occ_other(path_occ(last_sym, info_q.params.modu), ml_bit_q) : '0;
    for (int unsigned q = 0; q < QBITS; q++) begin
      if (hor_valid_q && hor_other_q[0][q]) begin
        wr_ped[q] = hor_ped_q[0];
      end else if (hor_valid_q && hor_other_q[1][q]) begin
        wr_ped[q] = hor_ped_q[1];
      end else begin
        wr_ped[q] = ann_i.path.ped;
      end
      wr[q] = ((hor_valid_q & (hor_other_q[0][q] | hor_other_q[1][q])) | ann_other[q]) &
              ~filled_q[q];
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

  // One enable per entry: a start clears the entries and takes the first path (the head of the
  // hand-over, with its last-level symbol), a fill sets one and stores its PED.
  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < QBITS; q++) begin
      if (start_i) begin
        filled_q[q] <= 1'b0;
      end else if (wr[q]) begin
        filled_q[q] <= 1'b1;
        ped_q[q]    <= wr_ped[q];
      end
    end
    if (start_i) begin
      info_q <= start_info_i;
      ml_ped_q <= ho_pair_i[0].ped;
      ml_bit_q <= ml_bit_now;
      ann_cnt_q <= '0;
    end else if (ann_fire) begin
      ann_cnt_q <= ann_cnt_q + CNT_ONE;
      for (int unsigned e = 0; e < K_MAX; e++) begin
        if (surv_wr && (ann_cnt_q == CNT_W'(e))) begin
          surv_q[e] <= spath_pack(ann_i.path);
        end
      end
    end
  end

  assign info_o       = info_q;
  assign tab_o.ml_ped = ml_ped_q;
  assign tab_o.ml_bit = ml_bit_q;
  assign tab_o.filled = filled_q;
  assign tab_o.ped    = ped_q;

  // The entries a vector did not write hold an earlier vector's paths; the count goes along and
  // the unit zeroes them once, at the survivor queue's output.
  assign surv_o       = surv_q;
  assign surv_cnt_o   = (ann_cnt_q < info_q.params.k) ? ann_cnt_q : info_q.params.k;

endmodule
