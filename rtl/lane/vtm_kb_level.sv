// vtm_kb_level: one K-Best level stage of the detection lane (stage ST+1 of the specification).
// Function: works on complex row ROW = NT_MAX-1-floor(ST/2), its imaginary row for even ST and
//   its real row for odd ST. Contexts enter a queue that keeps only rows 0 .. ROW of R and z (the
//   rows this stage and the later ones read; the stage above drives the others 0). A vector
//   processed here (level >= 1) gets its first children in vtm_kb_fc (from the parents of the
//   stage above, or from the root at level 1), sorted in vtm_kb_sorter and expanded on demand in
//   vtm_kb_nc, which announces K_l one path per cycle to the next stage (and to the DP unit at
//   levels 2 .. 2NT-1, with DP_l through vtm_kb_dpq). A vector whose level here is below 1
//   passes through the queue. The stage accepts a context whose (NT, constellation, K) differ
//   from its own vectors' only when it is empty. The context leaves when the loop starts the
//   vector, without the rows no later stage reads; the DP unit gets the row of this level.
// Latency: from a vector's last parent to its first path 7 cycles (FC 5, insertion,
//   hand-over; the path bypasses the output FIFO when it is empty).
// Throughput: one path per cycle; a vector every max(n_l, 1) cycles when the stage above keeps
//   up, n_l = min(K, parents * M).
// Handshakes: all ports valid/ready. up_ctx_ready_o depends on up_ctx_i (its sizes) and on
//   flops; dn_ctx_valid_o on flops and lvl_dp_ctx_ready_i (through the one-entry DP context
//   FIFO's ready); dn_kb_valid_o/dn_kb_o on the loop's flops (FIFO bypass). Every ready input
//   reaches flops only, and lvl_dp_ctx_ready_i also dn_ctx_valid_o.
module vtm_kb_level
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned ST      = 0,
    parameter int unsigned K_MAX   = 16,
    parameter vtm_mod_e    MOD_MAX = MOD_QAM256
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Vector contexts from the stage above (the lane input for ST = 0)
    input  logic             up_ctx_valid_i,
    output logic             up_ctx_ready_o,
    input  vtm_lane_ctx_t    up_ctx_i,
    // K-Best paths of the level above (parents); not used at ST = 0. Their vid, level and
    // dp_cnt are for the DP unit; the bound checker compares vid with the queue.
    input  logic             up_kb_valid_i,
    output logic             up_kb_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_lane_kb_t     up_kb_i,
    // verilator lint_on UNUSEDSIGNAL
    // Vector contexts to the next stage (to the last-level/LLR unit from the last stage)
    output logic             dn_ctx_valid_o,
    input  logic             dn_ctx_ready_i,
    output vtm_lane_ctx_t    dn_ctx_o,
    // K-Best paths of this level to the next stage (or the last-level/LLR unit)
    output logic             dn_kb_valid_o,
    input  logic             dn_kb_ready_i,
    output vtm_lane_kb_t     dn_kb_o,
    // To the DP unit at levels 2 .. 2NT-1: context, K-Best paths, discarded paths
    output logic             lvl_dp_ctx_valid_o,
    input  logic             lvl_dp_ctx_ready_i,
    output vtm_lane_dp_ctx_t lvl_dp_ctx_o,
    output logic             lvl_dp_kb_valid_o,
    input  logic             lvl_dp_kb_ready_i,
    output vtm_lane_kb_t     lvl_dp_kb_o,
    output logic             lvl_dp_dp_valid_o,
    input  logic             lvl_dp_dp_ready_i,
    output vtm_lane_dp_t     lvl_dp_dp_o
);

  localparam int unsigned ROW = NT_MAX - 1 - ST / 2;
  localparam bit IS_IM = ((ST % 2) == 0);
  localparam int unsigned QD = 3;  // contexts between arrival and the start of their loop
  localparam int unsigned QPW = $clog2(QD);
  localparam int unsigned QCW = $clog2(QD + 1);
  // Rows that later stages and the last-level unit read: 0 .. KEEP_ROWS-1. The queue keeps
  // rows 0 .. ROW (RZ_BITS of the packed R and z); row ROW alone is ROW_BITS wide.
  localparam int unsigned KEEP_ROWS = IS_IM ? ROW + 1 : ROW;
  localparam int unsigned RZ_BITS = kb_rz_bits(ROW + 1);
  localparam int unsigned KEEP_BITS = kb_rz_bits(KEEP_ROWS);
  localparam int unsigned ROW_LO = kb_rz_bits(ROW);
  localparam int unsigned ROW_BITS = RZ_BITS - ROW_LO;
  // Parent symbols not decided at this level (layer ROW's re and, at the imaginary row, its im,
  // and every layer below ROW): the sorter and the NC loop do not keep them.
  localparam int unsigned PSYM_LO = 2 * ROW + (IS_IM ? 2 : 1);
  // Levels 2 .. 2NT-1 (DP levels) occur at this stage only from ST = 1 on.
  localparam bit HAS_DP = (ST >= 1);

  if (ST >= KB_STAGES) begin : gen_st_check
    $error("vtm_kb_level: ST must be below KB_STAGES");
  end
  if ((K_MAX < 2) || (K_MAX > K_LIMIT)) begin : gen_k_check
    $error("vtm_kb_level: K_MAX must be 2 .. K_LIMIT");
  end

  typedef logic signed [LVL_W+1:0] slvl_t;

  // Level of a vector at this stage: ST + 1 - 2 (NT_MAX - NT); below 1 the stage is passed.
  function automatic slvl_t vec_level(logic [NT_W-1:0] nt);
    return slvl_t'(ST + 1) - slvl_t'(2 * NT_MAX) + slvl_t'({nt, 1'b0});
  endfunction

  typedef struct packed {
    logic [NT_W-1:0] nt;
    vtm_mod_e        modu;
    logic [K_W-1:0]  k;
  } sizes_t;

  // Queue entry: the context without the rows below ROW's (in the packed order of kb_rz_pack).
  typedef struct packed {
    logic [VID_W-1:0]   vid;
    vtm_vec_tag_t       tag;
    vtm_det_params_t    params;
    logic [RZ_BITS-1:0] rz;
  } qent_t;

  // DP context FIFO entry: what the DP unit reads of the context (the level, vid, NT, the
  // constellation) with the row of this level.
  typedef struct packed {
    logic [LVL_W-1:0]    level;
    logic [VID_W-1:0]    vid;
    logic [NT_W-1:0]     nt;
    vtm_mod_e            modu;
    logic [ROW_BITS-1:0] row;
  } dpc_ent_t;

  // ---------------------------------------------------------------------------------------------
  // Context queue: tail (arrivals), fc (next vector for the FC block), head (next to start).
  // ---------------------------------------------------------------------------------------------
  qent_t  [   QD-1:0] q_mem_q;
  logic   [  QPW-1:0] q_wr_q;
  logic   [  QPW-1:0] q_fc_q;
  logic   [  QPW-1:0] q_rd_q;
  logic   [  QCW-1:0] q_cnt_q;  // contexts in the queue
  logic   [  QCW-1:0] q_fc_cnt_q;  // of those, not yet started in the FC block
  sizes_t             sizes_q;
  logic               q_push;
  logic               q_pop;
  logic               fc_done;  // the vector at q_fc_q has all its parents in the FC block
  logic               stage_empty;
  logic               loop_busy;
  logic               dpq_free;

  // The FC block reads the sizes and the row of its vector's entry, not the tag; its vid is for
  // the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  qent_t              q_fc_ctx;
  logic   [VID_W-1:0] q_fc_vid;
  // verilator lint_on UNUSEDSIGNAL
  qent_t              q_hd_ctx;
  logic   [ RZ_W-1:0] hd_diag;  // Re r[ROW][ROW] of the head vector
  slvl_t              fc_level;
  slvl_t              hd_level;

  assign q_fc_ctx    = q_mem_q[q_fc_q];
  assign q_fc_vid    = q_fc_ctx.vid;
  assign q_hd_ctx    = q_mem_q[q_rd_q];
  assign hd_diag     = q_hd_ctx.rz[ROW_LO+:RZ_W];  // first field of row ROW (kb_rz_pack)
  assign fc_level    = vec_level(q_fc_ctx.params.nt);
  assign hd_level    = vec_level(q_hd_ctx.params.nt);
  assign stage_empty = (q_cnt_q == '0) & ~loop_busy & dpq_free;

  always_comb begin
    logic same;
    same = (up_ctx_i.params.nt == sizes_q.nt) & (up_ctx_i.params.modu == sizes_q.modu)
         & (up_ctx_i.params.k == sizes_q.k);
    up_ctx_ready_o = (q_cnt_q != QCW'(QD)) & (stage_empty | same);
  end

  assign q_push = up_ctx_valid_i & up_ctx_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_wr_q     <= '0;
      q_fc_q     <= '0;
      q_rd_q     <= '0;
      q_cnt_q    <= '0;
      q_fc_cnt_q <= '0;
      sizes_q    <= '0;
    end else begin
      if (q_push) begin
        q_wr_q  <= ((q_wr_q == QPW'(QD - 1)) ? '0 : q_wr_q + QPW'(1'b1));
        sizes_q <= '{nt: up_ctx_i.params.nt, modu: up_ctx_i.params.modu, k: up_ctx_i.params.k};
      end
      if (fc_done) begin
        q_fc_q <= ((q_fc_q == QPW'(QD - 1)) ? '0 : q_fc_q + QPW'(1'b1));
      end
      if (q_pop) begin
        q_rd_q <= ((q_rd_q == QPW'(QD - 1)) ? '0 : q_rd_q + QPW'(1'b1));
      end
      q_cnt_q    <= q_cnt_q + QCW'(q_push) - QCW'(q_pop);
      q_fc_cnt_q <= q_fc_cnt_q + QCW'(q_push) - QCW'(fc_done);
    end
  end

  // Rows above ROW arrive 0 and are not stored; neither are the entries below the diagonal.
  qent_t q_in;

  always_comb begin
    q_in.vid    = up_ctx_i.vid;
    q_in.tag    = up_ctx_i.tag;
    q_in.params = up_ctx_i.params;
    q_in.rz     = RZ_BITS'(kb_rz_pack(up_ctx_i.r, up_ctx_i.z));
  end

  always_ff @(posedge clk_i) begin
    if (q_push) begin
      q_mem_q[q_wr_q] <= q_in;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Parents into the FC block: the root at level 1, else the stage above's paths. A vector that
  // passes the stage is marked started at once.
  // ---------------------------------------------------------------------------------------------
  logic        fc_avail;
  logic        fc_root;
  logic        fc_pass;
  logic        fc_in_valid;
  logic        fc_in_ready;
  vtm_kb_par_t fc_in;
  logic        fc_first_q;
  vtm_rmat_t   fc_r;
  vtm_zvec_t   fc_z;
  vtm_kb_row_t fc_row;

  assign fc_avail = (q_fc_cnt_q != '0);
  assign fc_root  = (fc_level == slvl_t'(1));
  assign fc_pass  = (fc_level < slvl_t'(1));

  always_comb begin
    fc_in.first = fc_first_q;
    if (fc_root) begin
      fc_in_valid = fc_avail;
      fc_in.last  = 1'b1;
      fc_in.rank  = '0;
      fc_in.ped   = '0;
      fc_in.path  = '0;
    end else begin
      fc_in_valid = fc_avail & ~fc_pass & up_kb_valid_i;
      fc_in.last  = up_kb_i.last;
      fc_in.rank  = up_kb_i.rank;
      fc_in.ped   = up_kb_i.path.ped;
      fc_in.path  = up_kb_i.path.sym;
    end
  end

  assign up_kb_ready_o = fc_avail & ~fc_root & ~fc_pass & fc_in_ready;
  assign fc_done = fc_avail & (fc_pass | (fc_in_valid & fc_in_ready & fc_in.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fc_first_q <= 1'b1;
    end else if (fc_in_valid && fc_in_ready) begin
      fc_first_q <= fc_in.last;
    end
  end

  // Row ROW of the vector at the FC pointer (vtm_kb_row reads no other row). The pointer stays
  // on the vector until its last parent is in, so the row is valid with every parent.
  assign fc_r = kb_rz_r(vtm_kb_rz_t'(q_fc_ctx.rz));
  assign fc_z = kb_rz_z(vtm_kb_rz_t'(q_fc_ctx.rz));

  vtm_kb_row #(
      .ROW     (ROW),
      .IS_IM   (IS_IM),
      .DMUL_ALL(1'b0)
  ) u_row (
      .r_i   (fc_r),
      .z_i   (fc_z),
      .nt_i  (q_fc_ctx.params.nt),
      .modu_i(q_fc_ctx.params.modu),
      .row_o (fc_row)
  );

  logic        fc_out_valid;
  logic        fc_out_ready;
  vtm_kb_ent_t fc_out_ent;
  logic        fc_out_last;

  vtm_kb_fc #(
      .ROW     (ROW),
      .IS_IM   (IS_IM),
      .MOD_MAX (MOD_MAX),
      .HOLD_ROW(1'b0)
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

  // ---------------------------------------------------------------------------------------------
  // Sorter and NC loop.
  // ---------------------------------------------------------------------------------------------
  logic        [      1:0]                 kb_fifo_count;
  // Fill levels are observed by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic        [      1:0]                 dpk_fifo_count;
  logic        [      0:0]                 dpc_fifo_count;
  logic        [ KCNT_W:0]                 sorter_count;
  // verilator lint_on UNUSEDSIGNAL

  logic                                    pair_valid;
  vtm_kb_ent_t [      1:0]                 pair;
  logic                                    pair_two;
  logic                                    pair_last;
  logic                                    pair_take;

  logic        [      1:0][SRT_SLOT_W-1:0] pair_slot;
  vtm_kb_pl_t  [K_MAX+1:0]                 srt_tab;
  vtm_kb_pl_t                              srt_hd_pl;

  vtm_kb_sorter #(
      .K_MAX  (K_MAX),
      .PAIR_PL(1'b0),
      .PSYM_LO(PSYM_LO)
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

  logic         loop_can_start;
  logic         loop_start;
  logic         loop_dp;
  logic         adv_ok;
  logic         ann_valid;
  vtm_lane_kb_t ann;
  localparam int unsigned NC_SLOTS = K_MAX + 2;  // vtm_kb_nc's NSL (hand-over by slot)
  logic                          dp_load;
  vtm_kb_nc_ent_t [   K_MAX-2:0] dp_ent;
  vtm_path_sym_t  [NC_SLOTS-1:0] dp_tab;
  logic           [  RANK_W-1:0] dp_cnt;
  logic                          kb_fifo_ready;
  logic                          dpk_fifo_ready;
  logic                          dpc_fifo_ready;
  logic                          hd_pass;
  logic                          hd_dp;
  logic           [  DMUL_W-1:0] hd_d2;

  assign hd_pass = (hd_level < slvl_t'(1));
  assign hd_dp   = HAS_DP & (hd_level >= slvl_t'(2));
  // 2 d of the head vector's row, for the SE steps of the loop.
  assign hd_d2   = hd_diag[RZ_W-1] ? '0 : DMUL_W'({hd_diag[RZ_W-2:0], 1'b0});

  // The head leaves when it passes the stage (its FC start is immediate: it may leave in the
  // cycle of that start), or when its first children are complete in the sorter and the loop
  // can take it.
  always_comb begin
    logic hd_started;
    hd_started = (q_fc_cnt_q < q_cnt_q) | (fc_avail & fc_pass & (q_fc_q == q_rd_q));
    if (hd_pass) begin
      dn_ctx_valid_o = (q_cnt_q != '0) & hd_started;
    end else begin
      dn_ctx_valid_o = (q_cnt_q != '0) & pair_valid & loop_can_start & (~hd_dp | dpc_fifo_ready);
    end
  end

  assign q_pop      = dn_ctx_valid_o & dn_ctx_ready_i;
  assign loop_start = q_pop & ~hd_pass;
  assign adv_ok     = kb_fifo_ready & (~loop_dp | dpk_fifo_ready);

  vtm_kb_nc #(
      .K_MAX  (K_MAX),
      .LAYER  (ROW),
      .IS_IM  (IS_IM),
      .SLOT_CP(1'b1),
      .PSYM_LO(PSYM_LO)
  ) u_nc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (loop_start),
      .start_vid_i  (q_hd_ctx.vid),
      .start_level_i(LVL_W'(unsigned'(hd_level))),
      .start_k_i    (q_hd_ctx.params.k),
      .start_d2_i   (hd_d2),
      .start_dp_i   (hd_dp),
      .can_start_o  (loop_can_start),
      .busy_o       (loop_busy),
      .dp_o         (loop_dp),
      .pair_i       (pair),
      .pair_two_i   (pair_two),
      .pair_last_i  (pair_last),
      .pair_take_o  (pair_take),
      .pair_slot_i  (pair_slot),
      .tab_i        (srt_tab),
      .hd_pl_i      (srt_hd_pl),
      .adv_ok_i     (adv_ok),
      .ann_valid_o  (ann_valid),
      .ann_o        (ann),
      .dp_free_i    (dpq_free),
      .dp_load_o    (dp_load),
      .dp_ent_o     (dp_ent),
      .dp_tab_o     (dp_tab),
      .dp_cnt_o     (dp_cnt)
  );

  // ---------------------------------------------------------------------------------------------
  // Outputs: the context without the rows no later stage reads, the paths through FIFOs.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    vtm_kb_rz_t rz;
    rz              = vtm_kb_rz_t'(q_hd_ctx.rz[KEEP_BITS-1:0]);
    dn_ctx_o.vid    = q_hd_ctx.vid;
    dn_ctx_o.tag    = q_hd_ctx.tag;
    dn_ctx_o.params = q_hd_ctx.params;
    dn_ctx_o.r      = kb_rz_r(rz);
    dn_ctx_o.z      = kb_rz_z(rz);
  end


  // The paths to the next stage: a two-entry FIFO that an announcement bypasses while it is
  // empty (the next stage's FC block takes the path in the cycle it is announced). The FIFO's
  // ready is registered, so the loop still advances on flops only.
  logic         kb_byp;
  logic         kb_fifo_in_valid;
  logic         kb_fifo_out_valid;
  vtm_lane_kb_t kb_fifo_out;

  assign kb_byp           = (kb_fifo_count == '0);
  assign kb_fifo_in_valid = ann_valid & ~(kb_byp & dn_kb_ready_i);
  assign dn_kb_valid_o    = kb_byp ? ann_valid : kb_fifo_out_valid;
  assign dn_kb_o          = kb_byp ? ann : kb_fifo_out;

  vtm_fifo #(
      .WIDTH($bits(vtm_lane_kb_t)),
      .DEPTH(2)
  ) u_kb_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (kb_fifo_in_valid),
      .in_ready_o (kb_fifo_ready),
      .in_data_i  (ann),
      .out_valid_o(kb_fifo_out_valid),
      .out_ready_i(dn_kb_ready_i),
      .out_data_o (kb_fifo_out),
      .count_o    (kb_fifo_count)
  );

  vtm_fifo #(
      .WIDTH($bits(vtm_lane_kb_t)),
      .DEPTH(2)
  ) u_dpk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ann_valid & loop_dp),
      .in_ready_o (dpk_fifo_ready),
      .in_data_i  (ann),
      .out_valid_o(lvl_dp_kb_valid_o),
      .out_ready_i(lvl_dp_kb_ready_i),
      .out_data_o (lvl_dp_kb_o),
      .count_o    (dpk_fifo_count)
  );

  // One context per vector (every I >= 4 cycles): one entry suffices, and it takes the next
  // vector's context in the cycle the DP unit takes the previous one (its ready follows
  // lvl_dp_ctx_ready_i, an AND of the DP stage's registered FIFO readies). It holds what the DP
  // unit reads: the level, vid, NT, the constellation and row ROW of R and z (the tag, the other
  // parameters and the other rows are 0).
  dpc_ent_t dpc_in;
  dpc_ent_t dpc_out;

  always_comb begin
    dpc_in.level = LVL_W'(unsigned'(hd_level));
    dpc_in.vid   = q_hd_ctx.vid;
    dpc_in.nt    = q_hd_ctx.params.nt;
    dpc_in.modu  = q_hd_ctx.params.modu;
    dpc_in.row   = q_hd_ctx.rz[RZ_BITS-1:ROW_LO];
  end

  vtm_fifo #(
      .WIDTH($bits(dpc_ent_t)),
      .DEPTH(1)
  ) u_dpc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (loop_start & hd_dp),
      .in_ready_o (dpc_fifo_ready),
      .in_data_i  (dpc_in),
      .out_valid_o(lvl_dp_ctx_valid_o),
      .out_ready_i(lvl_dp_ctx_ready_i),
      .out_data_o (dpc_out),
      .count_o    (dpc_fifo_count)
  );

  always_comb begin
    vtm_kb_rz_t rz;
    rz                           = vtm_kb_rz_t'(dpc_out.row) << ROW_LO;
    lvl_dp_ctx_o                 = '0;
    lvl_dp_ctx_o.level           = dpc_out.level;
    lvl_dp_ctx_o.ctx.vid         = dpc_out.vid;
    lvl_dp_ctx_o.ctx.params.nt   = dpc_out.nt;
    lvl_dp_ctx_o.ctx.params.modu = dpc_out.modu;
    lvl_dp_ctx_o.ctx.r           = kb_rz_r(rz);
    lvl_dp_ctx_o.ctx.z           = kb_rz_z(rz);
  end

  vtm_kb_dpq #(
      .K_MAX   (K_MAX),
      .LAYER_LO(ROW),
      .SLOTS   (NC_SLOTS)
  ) u_dpq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (dp_load),
      .load_vid_i  (ann.vid),
      .load_level_i(ann.level),
      .load_ent_i  (dp_ent),
      .load_tab_i  (dp_tab),
      .load_cnt_i  (dp_cnt),
      .free_o      (dpq_free),
      .out_valid_o (lvl_dp_dp_valid_o),
      .out_ready_i (lvl_dp_dp_ready_i),
      .out_o       (lvl_dp_dp_o)
  );

endmodule
