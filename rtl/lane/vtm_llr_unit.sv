// vtm_llr_unit: last-level and LLR unit of the detection lane (the thesis, sections 3.3.3,
//   3.3.4 and 4.4.6 to 4.4.8; specification, section "Last-level and LLR unit").
// Function: the paths of K_(2NT-1) enter the last stage's first-child block (vtm_kb_fc, row 0,
//   real part) and insertion sorter (vtm_kb_sorter); two NC loops (vtm_kb_nc) take the vectors
//   in turn and expand each on demand to E = min(2K-1, n M) announcements in key order. Beside
//   each loop a bank (vtm_llr_bank) fills the minimum-PED table: the sorted hand-over of the ZF
//   paths fills the bits of levels 1 .. 2NT-1, the announcements the last level's bits, and the
//   first K announcements are the survivor list. The relaxed fill (vtm_llr_fill) fills a DP
//   table from the DP unit's sorted chosen DPs while the loop expands and joins it with the
//   complete bank (the bank's empty entries take the DP table's); vtm_llr_calc computes,
//   scales, rounds and saturates the LLRs and drives the output with the tag (killed ORed with
//   the kill mask), the two counters and the survivor list (for the capture unit).
// Latency: about 3K + 16 cycles from the vector's first K-Best path to its output (one in the
//   input register of the paths).
// Throughput: one vector per max(K, 4) cycles (each loop has two intervals per vector).
// Handshakes: valid/ready on every port, vectors in lane order; llr_cap_surv_o is valid with
//   llr_rob_valid_o. A vector with NT = 1 takes no DP transfer.
module vtm_llr_unit
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
  import vtm_llr_pkg::*;
#(
    parameter int unsigned K_MAX   = 16,
    parameter vtm_mod_e    MOD_MAX = MOD_QAM256
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // From the last level stage: vector contexts (every vector) and the paths of K_(2NT-1)
    input  logic          lvl_llr_ctx_valid_i,
    output logic          lvl_llr_ctx_ready_o,
    input  vtm_lane_ctx_t lvl_llr_ctx_i,
    input  logic          lvl_llr_kb_valid_i,
    output logic          lvl_llr_kb_ready_o,
    input  vtm_lane_kb_t  lvl_llr_kb_i,
    // From the DP unit: chosen DPs completed to the last level, sorted, two per transfer
    input  logic          dp_llr_cdp_valid_i,
    output logic          dp_llr_cdp_ready_o,
    input  vtm_lane_cdp_t dp_llr_cdp_i,
    // Kill mask of the job contexts
    input  vtm_ctx_mask_t kill_mask_i,
    // LLRs, tag and counters; survivor list with them
    output logic          llr_rob_valid_o,
    input  logic          llr_rob_ready_i,
    output vtm_lane_out_t llr_rob_data_o,
    output vtm_llr_surv_t llr_cap_surv_o
);

  localparam int unsigned ROW_DEPTH = 2;  // contexts waiting for the FC block
  localparam int unsigned VEC_DEPTH = 6;  // contexts waiting for a loop
  // Vectors between the input and the output (tags) and vectors with DPs waiting for the relaxed
  // fill (constellations): the highest fill level over every lane test, both parameter sets
  // (9 and 8), plus one, as the DP stages' queues (vtm_dp_stage); both were 12.
  localparam int unsigned TAG_DEPTH = 10;
  localparam int unsigned DPM_DEPTH = 9;
  localparam int unsigned SURV_DEPTH = 3;  // survivor lists between the fill and the output
  localparam logic [NT_W-1:0] NT_ONE = 1;

  if ((K_MAX < 2) || (K_MAX > K_LIMIT)) begin : gen_k_check
    $error("vtm_llr_unit: K_MAX must be 2 .. K_LIMIT");
  end

  typedef struct packed {
    vtm_llr_info_t     info;
    logic [DMUL_W-1:0] d2;    // 2 d of row 0, for the loop's SE steps
  } vec_t;

  typedef struct packed {
    logic [VID_W-1:0] vid;
    vtm_vec_tag_t     tag;
  } tag_t;

  typedef vtm_llr_spath_t [K_MAX-1:0] surv_t;

  // A survivor list (symbols without their least significant bits), the number of its valid
  // entries and the vector's NT: the output restores the symbols and zeroes the other entries.
  typedef struct packed {
    logic [K_W-1:0]  cnt;
    logic [NT_W-1:0] nt;
    surv_t           list;
  } surv_ent_t;

  logic          [ $clog2(ROW_DEPTH+1)-1:0] row_count;
  logic          [ $clog2(VEC_DEPTH+1)-1:0] vec_count;
  logic          [ $clog2(TAG_DEPTH+1)-1:0] tag_count;
  logic          [ $clog2(DPM_DEPTH+1)-1:0] dpm_count;
  logic          [$clog2(SURV_DEPTH+1)-1:0] surv_count;
  logic          [                KCNT_W:0] sorter_count;
  // Values no logic reads (fill levels and flags, for the bound checker); slang exempts the name
  // _ from its unused checks.
  // verilator lint_off UNUSEDSIGNAL
  logic                                     _;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------------------------
  // Contexts: row 0 for the FC block, sizes for the loops, tags for the output.
  // ---------------------------------------------------------------------------------------------
  vtm_dp_slice_t                            row_in;
  vec_t                                     vec_in;
  tag_t                                     tag_in;
  logic                                     row_in_ready;
  logic                                     vec_in_ready;
  logic                                     tag_in_ready;
  logic                                     dpm_in_ready;
  logic                                     ctx_fire;

  always_comb begin
    row_in.vid = lvl_llr_ctx_i.vid;
    row_in.level = {lvl_llr_ctx_i.params.nt, 1'b0};
    row_in.nt = lvl_llr_ctx_i.params.nt;
    row_in.modu = lvl_llr_ctx_i.params.modu;
    row_in.r = lvl_llr_ctx_i.r[0];
    row_in.z = lvl_llr_ctx_i.z[0];
    vec_in.info.vid = lvl_llr_ctx_i.vid;
    vec_in.info.params = lvl_llr_ctx_i.params;
    vec_in.d2         = lvl_llr_ctx_i.r[0][0].re[RZ_W-1] ? '0 :
                        DMUL_W'({lvl_llr_ctx_i.r[0][0].re[RZ_W-2:0], 1'b0});
    tag_in.vid = lvl_llr_ctx_i.vid;
    tag_in.tag = lvl_llr_ctx_i.tag;
  end

  assign lvl_llr_ctx_ready_o = row_in_ready & vec_in_ready & tag_in_ready & dpm_in_ready;
  assign ctx_fire            = lvl_llr_ctx_valid_i & lvl_llr_ctx_ready_o;

  logic                row_valid;
  logic                row_pop;
  vtm_dp_slice_t       row;
  logic                vec_valid;
  logic                vec_pop;
  vec_t                vec;
  logic                tag_valid;
  logic                tag_pop;
  tag_t                tag;
  logic                dpm_valid;
  logic                dpm_pop;
  logic          [1:0] dpm_modu;

  vtm_fifo #(
      .WIDTH($bits(vtm_dp_slice_t)),
      .DEPTH(ROW_DEPTH)
  ) u_row_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_fire),
      .in_ready_o (row_in_ready),
      .in_data_i  (row_in),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_data_o (row),
      .count_o    (row_count)
  );

  vtm_fifo #(
      .WIDTH($bits(vec_t)),
      .DEPTH(VEC_DEPTH)
  ) u_vec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_fire),
      .in_ready_o (vec_in_ready),
      .in_data_i  (vec_in),
      .out_valid_o(vec_valid),
      .out_ready_i(vec_pop),
      .out_data_o (vec),
      .count_o    (vec_count)
  );

  vtm_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_fire),
      .in_ready_o (tag_in_ready),
      .in_data_i  (tag_in),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag),
      .count_o    (tag_count)
  );

  // Constellation of the vectors that have DPs (NT >= 2), for the relaxed fill's DP table.
  vtm_fifo #(
      .WIDTH($bits(vtm_mod_e)),
      .DEPTH(DPM_DEPTH)
  ) u_dpm_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_fire & (lvl_llr_ctx_i.params.nt != NT_ONE)),
      .in_ready_o (dpm_in_ready),
      .in_data_i  (lvl_llr_ctx_i.params.modu),
      .out_valid_o(dpm_valid),
      .out_ready_i(dpm_pop),
      .out_data_o (dpm_modu),
      .count_o    (dpm_count)
  );

  // ---------------------------------------------------------------------------------------------
  // First children at the last level (ZF paths and the loops' first entries), then the sorter.
  // ---------------------------------------------------------------------------------------------
  vtm_rmat_t   row_r;
  vtm_zvec_t   row_z;
  vtm_kb_row_t fc_row;
  vtm_kb_par_t fc_in;
  logic        fc_in_valid;
  logic        fc_in_ready;
  logic        fc_first_q;
  logic        fc_out_valid;
  logic        fc_out_ready;
  vtm_kb_ent_t fc_out_ent;
  logic        fc_out_last;

  always_comb begin
    row_r    = '0;
    row_z    = '0;
    row_r[0] = row.r;
    row_z[0] = row.z;
  end

  vtm_kb_row #(
      .ROW     (0),
      .IS_IM   (1'b0),
      .DMUL_ALL(1'b0)   // the first-child block reads d alone and makes the multiples
  ) u_row (
      .r_i   (row_r),
      .z_i   (row_z),
      .nt_i  (row.nt),
      .modu_i(row.modu),
      .row_o (fc_row)
  );

  // Input register of K_(2NT-1): the paths enter the first-child block from flops, not from the
  // port (a path from the port into the block's products does not fit 2 ns with the input delay
  // of a unit port). Two entries keep one path per cycle with a registered ready; one cycle of
  // latency.
  logic               kbr_valid;
  logic               kbr_ready;
  // vid, level and dp_cnt are for the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  vtm_lane_kb_t       kbr;
  // verilator lint_on UNUSEDSIGNAL
  logic         [1:0] kbr_count;

  vtm_fifo #(
      .WIDTH($bits(vtm_lane_kb_t)),
      .DEPTH(2)
  ) u_kb_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lvl_llr_kb_valid_i),
      .in_ready_o (lvl_llr_kb_ready_o),
      .in_data_i  (lvl_llr_kb_i),
      .out_valid_o(kbr_valid),
      .out_ready_i(kbr_ready),
      .out_data_o (kbr),
      .count_o    (kbr_count)
  );

  assign fc_in.first = fc_first_q;
  assign fc_in.last  = kbr.last;
  assign fc_in.rank  = kbr.rank;
  assign fc_in.ped   = kbr.path.ped;
  assign fc_in.path  = kbr.path.sym;
  assign fc_in_valid = row_valid & kbr_valid;
  assign kbr_ready   = row_valid & fc_in_ready;
  assign row_pop     = fc_in_valid & fc_in_ready & fc_in.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fc_first_q <= 1'b1;
    end else if (fc_in_valid && fc_in_ready) begin
      fc_first_q <= fc_in.last;
    end
  end

  vtm_kb_fc #(
      .ROW    (0),
      .IS_IM  (1'b0),
      .MOD_MAX(MOD_MAX)
  ) u_fc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fc_in_valid),
      .in_ready_o (fc_in_ready),
      .in_par_i   (fc_in),
      .row_i      (fc_row),
      .out_valid_o(fc_out_valid),
      .out_ready_i(fc_out_ready),
      .out_ent_o  (fc_out_ent),
      .out_last_o (fc_out_last)
  );

  logic                                    pair_valid;
  vtm_kb_ent_t [      1:0]                 pair;
  logic                                    pair_two;
  logic                                    pair_last;
  logic                                    pair_take;
  // The hand-over by slot is not used here (the pair carries its payloads).
  logic        [      1:0][SRT_SLOT_W-1:0] pair_slot;
  vtm_kb_pl_t  [K_MAX+1:0]                 srt_tab;
  vtm_kb_pl_t                              srt_hd_pl;

  vtm_kb_sorter #(
      .K_MAX(K_MAX)
  ) u_sorter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (fc_out_valid),
      .in_ready_o  (fc_out_ready),
      .in_ent_i    (fc_out_ent),
      .in_last_i   (fc_out_last),
      .pair_valid_o(pair_valid),
      .pair_o      (pair),
      .pair_two_o  (pair_two),
      .pair_last_o (pair_last),
      .pair_take_i (pair_take),
      .pair_slot_o (pair_slot),
      .tab_o       (srt_tab),
      .hd_pl_o     (srt_hd_pl),
      .count_o     (sorter_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Two NC loops take the vectors in turn; ho_sel_q is the loop of the sorter's next (or
  // current) hand-over.
  // ---------------------------------------------------------------------------------------------
  logic                               ho_sel_q;
  logic                               ho_busy_q;  // a hand-over is in progress
  logic          [      1:0]          loop_busy;
  logic                               start_ok;
  logic          [      1:0]          start_q;
  logic          [      1:0]          start;
  logic          [      1:0]          can_start;
  logic          [      1:0]          take;
  logic          [      1:0]          ann_valid;
  vtm_lane_kb_t  [      1:0]          ann;
  logic          [      1:0]          bank_free;
  logic          [      1:0]          bank_free_next;
  logic          [      1:0]          bank_done;
  logic          [      1:0]          bank_done_next;
  logic          [      1:0]          bank_take;
  logic          [      1:0]          take_d;
  logic          [      1:0]          start_d;
  logic                               pair_valid_next;
  vtm_llr_info_t [      1:0]          bank_info;
  vtm_llr_tab_t  [      1:0]          bank_tab;
  surv_t         [      1:0]          bank_surv;
  logic          [      1:0][K_W-1:0] bank_surv_cnt;
  logic          [  K_W-1:0]          start_k;
  logic          [LVL_W-1:0]          start_level;

  // The start is a registered event: it reaches the enables of the sorter's list, the loop's
  // list and the bank (thousands of flops), so it comes straight from a flop (start_q) whose D
  // input is decided one cycle ahead. A start in cycle t+1 needs, in cycle t: no start and no
  // hand-over in progress (then nothing takes a sorter pair in cycle t, and the sorter still
  // offers its vector in cycle t+1, or offers it then because its last first child enters in
  // cycle t), a context, the loop idle in cycle t+1 (idle now or announcing its last path) and
  // the bank free in cycle t+1 (free now, or taken by the relaxed fill in cycle t+1). The
  // start is as early as the one decided in its own cycle, except after a hand-over: the next
  // one is decided in the cycle after its last pair (a cycle later, within the interval).
  assign pair_valid_next = pair_valid | (fc_out_valid & fc_out_ready & fc_out_last);
  assign start_ok = ~|start_q & ~ho_busy_q & pair_valid_next & vec_valid &
                    can_start[ho_sel_q] & bank_free_next[ho_sel_q];
  assign start_d = {start_ok & ho_sel_q, start_ok & ~ho_sel_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= start_d;
    end
  end

  assign start = start_q;
  assign vec_pop = |start_q;
  assign pair_take = |take;
  assign start_k = K_W'({vec.info.params.k, 1'b0} - 1);  // E <= 2K - 1
  assign start_level = {vec.info.params.nt, 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ho_sel_q  <= 1'b0;
      ho_busy_q <= 1'b0;
    end else if (|start) begin
      ho_busy_q <= ~pair_last;
      if (pair_last) begin
        ho_sel_q <= ~ho_sel_q;
      end
    end else if (ho_busy_q && take[ho_sel_q] && pair_last) begin
      ho_busy_q <= 1'b0;
      ho_sel_q  <= ~ho_sel_q;
    end
  end

  // The loops' DP outputs are not used at the last level.
  logic           [1:0]                    loop_dp;
  logic           [1:0]                    loop_dp_load;
  vtm_kb_nc_ent_t [1:0][        K_MAX-2:0] loop_dp_ent;
  vtm_path_sym_t  [1:0][K_MAX+K_MAX%2-1:0] loop_dp_tab;  // vtm_kb_nc's NSL slots
  logic           [1:0][       RANK_W-1:0] loop_dp_cnt;

  for (genvar b = 0; b < 2; b++) begin : gen_loop

    vtm_kb_nc #(
        .K_MAX(K_MAX),
        .LAYER(0),
        .IS_IM(1'b0)
    ) u_nc (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (start[b]),
        .start_vid_i  (vec.info.vid),
        .start_level_i(start_level),
        .start_k_i    (start_k),
        .start_d2_i   (vec.d2),
        .start_dp_i   (1'b0),
        .can_start_o  (can_start[b]),
        .busy_o       (loop_busy[b]),
        .dp_o         (loop_dp[b]),
        .pair_i       (pair),
        .pair_two_i   (pair_two),
        .pair_last_i  (pair_last),
        .pair_take_o  (take[b]),
        .pair_slot_i  (pair_slot),
        .tab_i        (srt_tab),
        .hd_pl_i      (srt_hd_pl),
        .adv_ok_i     (1'b1),
        .ann_valid_o  (ann_valid[b]),
        .ann_o        (ann[b]),
        .dp_free_i    (1'b1),
        .dp_load_o    (loop_dp_load[b]),
        .dp_ent_o     (loop_dp_ent[b]),
        .dp_tab_o     (loop_dp_tab[b]),
        .dp_cnt_o     (loop_dp_cnt[b])
    );

    vtm_llr_bank #(
        .K_MAX(K_MAX)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (start[b]),
        .start_info_i(vec.info),
        .ho_i        (take[b]),
        .ho_pair_i   (pair),
        .ho_two_i    (pair_two),
        .ann_valid_i (ann_valid[b]),
        .ann_i       (ann[b]),
        .take_i      (bank_take[b]),
        .take_next_i (take_d[b]),
        .free_o      (bank_free[b]),
        .free_next_o (bank_free_next[b]),
        .done_o      (bank_done[b]),
        .done_next_o (bank_done_next[b]),
        .info_o      (bank_info[b]),
        .tab_o       (bank_tab[b]),
        .surv_o      (bank_surv[b]),
        .surv_cnt_o  (bank_surv_cnt[b])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Relaxed fill (banks in turn), survivor queue, LLRs and output. The take of a complete bank
  // is a registered event (take_q: the fill's bank register, the bank's release and the
  // survivor queue's write), decided one cycle ahead from the bank's, the fill's and the
  // survivor queue's state in the next cycle; it is as early as a take decided in its own
  // cycle from those flags.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SURV_CW = $clog2(SURV_DEPTH + 1);  // survivor queue fill level
  localparam logic [SURV_CW-1:0] SURV_FULL = SURV_CW'(SURV_DEPTH);

  logic                                 rsel_q;
  logic                                 rsel_next;
  logic                                 take_ok;
  logic         [                  1:0] take_q;
  logic                                 fill_take;
  logic                                 fill_free_next;
  logic                                 surv_in_ready;
  logic                                 surv_valid;
  logic                                 surv_pop;
  logic         [          SURV_CW-1:0] surv_count_next;
  surv_ent_t                            surv_in;
  logic         [$bits(surv_ent_t)-1:0] surv_bits;
  surv_ent_t                            surv;
  logic                                 res_load;
  logic                                 res_ready_next;
  vtm_llr_res_t                         res;

  assign fill_take = |take_q;
  assign bank_take = take_q;
  assign rsel_next = rsel_q ^ fill_take;
  assign surv_count_next = surv_count + SURV_CW'(fill_take) - SURV_CW'(surv_pop);
  assign take_ok = bank_done_next[rsel_next] & fill_free_next & (surv_count_next != SURV_FULL);
  assign take_d = {take_ok & rsel_next, take_ok & ~rsel_next};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
      rsel_q <= 1'b0;
    end else begin
      take_q <= take_d;
      rsel_q <= rsel_next;
    end
  end

  vtm_llr_fill u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bank_take_i     (fill_take),
      .free_next_o     (fill_free_next),
      .bank_info_i     (bank_info[rsel_q]),
      .bank_tab_i      (bank_tab[rsel_q]),
      .dpm_valid_i     (dpm_valid),
      .dpm_pop_o       (dpm_pop),
      .dpm_modu_i      (vtm_mod_e'(dpm_modu)),
      .cdp_valid_i     (dp_llr_cdp_valid_i),
      .cdp_ready_o     (dp_llr_cdp_ready_o),
      .cdp_i           (dp_llr_cdp_i),
      .res_load_o      (res_load),
      .res_ready_next_i(res_ready_next),
      .res_o           (res)
  );

  vtm_fifo #(
      .WIDTH($bits(surv_ent_t)),
      .DEPTH(SURV_DEPTH)
  ) u_surv_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fill_take),
      .in_ready_o (surv_in_ready),
      .in_data_i  (surv_in),
      .out_valid_o(surv_valid),
      .out_ready_i(surv_pop),
      .out_data_o (surv_bits),
      .count_o    (surv_count)
  );

  vtm_llr_calc u_calc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .res_load_i      (res_load),
      .res_ready_next_o(res_ready_next),
      .res_i           (res),
      .tag_valid_i     (tag_valid),
      .tag_pop_o       (tag_pop),
      .tag_i           (tag.tag),
      .kill_mask_i     (kill_mask_i),
      .surv_pop_o      (surv_pop),
      .out_valid_o     (llr_rob_valid_o),
      .out_ready_i     (llr_rob_ready_i),
      .out_o           (llr_rob_data_o)
  );

  assign surv_in.cnt  = bank_surv_cnt[rsel_q];
  assign surv_in.nt   = bank_info[rsel_q].params.nt;
  assign surv_in.list = bank_surv[rsel_q];
  assign surv         = surv_ent_t'(surv_bits);

  always_comb begin
    llr_cap_surv_o = '0;
    for (int unsigned e = 0; e < K_MAX; e++) begin
      if (K_W'(e) < surv.cnt) begin
        llr_cap_surv_o[e] = spath_unpack(surv.list[e], surv.nt);
      end
    end
  end

  assign _ = ^{
      row_count, vec_count, tag_count, dpm_count, sorter_count, kbr_count, surv_valid,
      row.vid, tag.vid, row.level, loop_busy, surv_in_ready, bank_free, bank_done, loop_dp,
      loop_dp_load, loop_dp_ent, loop_dp_tab, loop_dp_cnt
  };

endmodule
