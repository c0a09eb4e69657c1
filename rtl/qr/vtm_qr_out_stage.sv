// vtm_qr_out_stage: output controller of the QR engine.
// Function: takes each tile from S4 as the index of its register bank slot (results still in
//   S4's processor are written to that slot) and converts it as its words become final, which
//   the word tags tell (row i is final at tag min(2i + 2, passes)): first R column by column,
//   two rows per cycle, R[i][k] for i <= k < NT multiplied by the constellation's normalisation
//   constant (canonical-signed-digit shift-add, vtm_qr_csd, round half up, saturation to Q5.10),
//   then z vector by vector, z_v[i] for i < NT rounded to Q5.10 (rs(w, 5), saturation); every
//   other entry, and the imaginary part of the diagonal, is 0. It reads one bank column per
//   cycle through the read port of the tile's bank slot (vtm_qr_bank_rd), whose stage
//   requesters are idle once S4 has handed the tile over. The tile's header and error flag
//   are held from the load and its direction record from the cycle R is complete, so the bank
//   slot is released as soon as every item is converted and S4 has written its last result.
//   Once R and every z are converted the vectors leave (vtm_qr_vec_t, R repeated) on
//   consecutive cycles; the direction record of a TILE_H tile with group_last = 0 is offered
//   once R is converted, with the tile's header beside it (qr_rep_hdr_o: record entry and
//   generation). The tile is done when every vector and the record have been taken and the
//   bank slot has been released.
// Latency: 1 cycle from the last z word to the first vector; 3 from the last R word.
// Handshakes: qr_dist and qr_rep valid/ready, each payload held while not accepted.
module vtm_qr_out_stage
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter vtm_mod_e    MOD_MAX    = MOD_QAM256,
    parameter int unsigned BANK_SLOTS = QR_BANK_SLOTS
) (
    input logic clk_i,
    input logic rst_ni,
    // From S4
    output logic prev_load_ready_o,
    input logic prev_load_valid_i,
    input logic [QR_SLOT_W-1:0] prev_load_slot_i,
    input vtm_tile_hdr_t prev_load_hdr_i,
    input logic prev_load_busy_i,
    input logic prev_done_valid_i,
    input logic [QR_SLOT_W-1:0] prev_done_slot_i,
    // Bank read port (vtm_qr_bank_rd): the column this controller reads; per bank slot the
    // column read and its word tags
    output logic rd_valid_o,
    output logic [BANK_SLOTS-1:0] rd_slot_o,
    output vtm_qr_op_t rd_op_o,
    input vtm_qr_cw_t [BANK_SLOTS-1:0][NR_MAX-1:0] rd_col_i,
    input logic [BANK_SLOTS-1:0][NR_MAX-1:0][1:0][QR_TAG_W-1:0] rd_tags_i,
    // Shared register bank: headers, error flags and records; release of the tile's slot
    input vtm_qr_meta_t [BANK_SLOTS-1:0] bank_meta_i,
    output logic bank_release_valid_o,
    output logic [QR_SLOT_W-1:0] bank_release_slot_o,
    // Vectors to the distributor
    output logic qr_dist_valid_o,
    input logic qr_dist_ready_i,
    output vtm_qr_vec_t qr_dist_data_o,
    // Direction record to the rotation replay
    output logic qr_rep_valid_o,
    input logic qr_rep_ready_i,
    output vtm_dirrec_t qr_rep_rec_o,
    output vtm_tile_hdr_t qr_rep_hdr_o,  // the record's tile header
    // A tile's first vector taken (it no longer counts for admission), and a tile is held
    output logic tile_out_o,
    output logic busy_o
);

  localparam int unsigned NSel = int'(MOD_MAX) + 1;
  localparam int unsigned NormPc = QR_CSD_NORM_P;
  localparam int unsigned NormShift = NormPc + QR_Z_SHIFT;
  localparam int unsigned NormOutW = QR_ACC_W - NormShift;
  localparam int unsigned SelW = (NSel > 1) ? $clog2(NSel) : 1;
  localparam int unsigned ZW = QR_W - QR_Z_SHIFT + 1;
  // Conversion items: R columns 0 .. NT_MAX-1, then z vectors 0 .. Y_PER_TILE-1.
  localparam int unsigned Items = NT_MAX + Y_PER_TILE;
  localparam int unsigned ItemW = $clog2(Items + 1);
  // R is converted two rows per cycle: row pair q holds rows 2q and 2q + 1.
  localparam int unsigned Pairs = NT_MAX / 2;
  localparam int unsigned PairW = $clog2(Pairs);

  if ((NT_MAX != 4) || (NR_MAX < NT_MAX)) begin : gen_size_check
    $error("vtm_qr_out_stage: the row pairs are written for NT_MAX = 4");
  end

  // Normalisation constants up to MOD_MAX, all aligned to 2^-QR_CSD_NORM_P.
  function automatic vtm_qr_csd_t [NSel-1:0] norm_consts();
    vtm_qr_csd_t [NSel-1:0] c;
    for (int unsigned m = 0; m < NSel; m++) begin
      c[m] = QR_CSD_NORM[m];
    end
    return c;
  endfunction

  localparam vtm_qr_csd_t [NSel-1:0] NormConsts = norm_consts();
  localparam vtm_dirrec_t RecMask = qr_rec_mask();
  localparam int unsigned YIdxW = $clog2(Y_PER_TILE);

  typedef logic signed [NormOutW-1:0] norm_out_t;
  typedef logic signed [RZ_W-1:0] rz_t;
  localparam rz_t RzMax = signed'({1'b0, {(RZ_W - 1) {1'b1}}});
  localparam rz_t RzMin = signed'({1'b1, {(RZ_W - 1) {1'b0}}});
  localparam rz_t RzZero = signed'(RZ_W'(0));

  logic                                                       full_q;
  logic                                                       prev_busy_q;
  logic                                                       released_q;
  vtm_tile_hdr_t                                              hdr_q;
  logic                                                       err_q;
  vtm_dirrec_t                                                rec_q;
  logic          [     ItemW-1:0]                             item_q;
  logic          [     PairW-1:0]                             pair_q;
  logic          [    NT_MAX-1:0]                             r_col_done_q;
  logic          [Y_PER_TILE-1:0]                             z_done_q;
  logic          [      YT_W-1:0]                             vec_q;
  logic                                                       vecs_sent_q;
  logic                                                       rec_needed;
  logic                                                       rec_taken_q;
  logic          [ QR_SLOT_W-1:0]                             bslot_q;
  // The same bank slot one-hot, for the read port request only (a register of its own keeps
  // the column selects' load off the read port's path).
  logic          [BANK_SLOTS-1:0]                             rd_slot_q;
  vtm_qr_cw_t    [    NR_MAX-1:0]                             col_words;
  logic          [    NR_MAX-1:0][         1:0][QR_TAG_W-1:0] col_tags;
  logic          [   QR_PASS_W:0]                             npass;
  logic          [    NR_MAX-1:0][QR_TAG_W-1:0]               row_final;
  logic                                                       item_is_r;
  logic          [  QR_ROW_W-1:0]                             item_col;
  logic          [     PairW-1:0]                             item_pair_last;
  logic          [      YT_W-1:0]                             item_vec;
  logic          [     YIdxW-1:0]                             item_yv;
  logic          [  QR_COL_W-1:0]                             item_zcol;
  logic                                                       item_ready;
  logic                                                       item_next;
  logic                                                       z_all;
  logic                                                       r_issue;
  logic                                                       r_col_end;
  logic                                                       z_issue;
  logic          [           1:0][         1:0]               csd_valid;
  norm_out_t     [           1:0][         1:0]               csd_y;
  logic                                                       conv_a_q;
  logic                                                       conv_b_q;
  logic          [  QR_ROW_W-1:0]                             col_a_q;
  logic          [  QR_ROW_W-1:0]                             col_b_q;
  logic          [     PairW-1:0]                             pair_a_q;
  logic          [     PairW-1:0]                             pair_b_q;
  logic                                                       end_a_q;
  logic                                                       end_b_q;
  logic          [    NT_MAX-1:0]                             r_col_done_d;
  logic                                                       r_done;
  logic                                                       release_now;
  logic                                                       vec_take;
  logic                                                       vec_last;
  logic                                                       rec_take;
  logic                                                       done;
  vtm_rmat_t                                                  r_q;
  vtm_rz_cplx_t  [Y_PER_TILE-1:0][  NT_MAX-1:0]               z_q;

  // Last row pair of R column k: the pair of the diagonal, k / 2; a column at or beyond NT (all
  // zero) has one item, pair 0.
  function automatic logic [PairW-1:0] pair_last(input logic [QR_ROW_W-1:0] col,
                                                 input logic [NT_W-1:0] nt);
    if (NT_W'(col) < nt) begin
      return col[1+:PairW];
    end
    return '0;
  endfunction

  // The tile's column while it holds its bank slot: R column item_col, or the y column of
  // item_zcol, read through its bank slot's read port.
  always_comb begin
    rd_op_o     = '0;
    rd_op_o.col = item_is_r ? QR_COL_W'(item_col) : item_zcol;
  end

  assign rd_valid_o        = full_q && !released_q;
  assign rd_slot_o         = rd_slot_q;
  assign col_words         = rd_col_i[bslot_q];
  assign col_tags          = rd_tags_i[bslot_q];
  assign prev_load_ready_o = !full_q;
  assign npass             = qr_num_passes(hdr_q.params.nr, hdr_q.params.nt);

  // Final tag of row i: the last pass touching row i is RE i, or the tile's last pass.
  always_comb begin
    for (int unsigned i = 0; i < NR_MAX; i++) begin
      row_final[i] = ((2 * i + 2) < npass) ? QR_TAG_W'(2 * i + 2) : npass[QR_TAG_W-1:0];
    end
  end

  // The next conversion item and whether its words are final (columns at and beyond NT are 0
  // and need no word).
  assign item_is_r      = (item_q < ItemW'(NT_MAX));
  assign item_col       = item_q[QR_ROW_W-1:0];
  assign item_pair_last = pair_last(item_col, hdr_q.params.nt);
  assign item_vec       = YT_W'(item_q - ItemW'(NT_MAX));
  assign item_yv        = item_vec[YIdxW-1:0];
  assign item_zcol      = QR_COL_W'(NT_MAX) + QR_COL_W'(item_yv);  // register bank column of z

  always_comb begin
    item_ready = 1'b1;
    if (item_is_r) begin
      for (int unsigned e = 0; e < 2; e++) begin
        if (({pair_q, 1'(e)} <= item_col) && (NT_W'(item_col) < hdr_q.params.nt)) begin
          if (col_tags[{pair_q, 1'(e)}][0] != row_final[{pair_q, 1'(e)}]) begin
            item_ready = 1'b0;
          end
          if (({pair_q, 1'(e)} != item_col)
              && (col_tags[{pair_q, 1'(e)}][1] != row_final[{pair_q, 1'(e)}])) begin
            item_ready = 1'b0;
          end
        end
      end
    end else begin
      for (int unsigned i = 0; i < NR_MAX; i++) begin
        if (i < hdr_q.params.nt) begin
          if ((col_tags[i][0] != row_final[i]) || (col_tags[i][1] != row_final[i])) begin
            item_ready = 1'b0;
          end
        end
      end
    end
  end

  // An R column advances by row pair while its words are final, an item when its last pair (or
  // its z vector) is issued; z items beyond nvec are skipped.
  assign r_issue = full_q && item_is_r && item_ready;
  assign r_col_end = r_issue && (pair_q == item_pair_last);
  assign z_issue = full_q && !item_is_r && (item_q != ItemW'(Items)) && item_ready
                   && (item_vec < hdr_q.nvec);
  assign item_next = r_col_end || z_issue || (full_q && !item_is_r
                     && (item_q != ItemW'(Items)) && (item_vec >= hdr_q.nvec));
  assign vec_take = qr_dist_valid_o & qr_dist_ready_i;
  assign vec_last = (vec_q == hdr_q.nvec - 1'b1);
  assign rec_needed = (hdr_q.kind == TILE_H) && !hdr_q.group_last;
  assign rec_take = qr_rep_valid_o & qr_rep_ready_i;

  // R columns complete: a column is done when the conversion of its last pair leaves the units.
  always_comb begin
    r_col_done_d = r_col_done_q;
    if (conv_b_q && end_b_q) begin
      r_col_done_d[col_b_q] = 1'b1;
    end
  end

  assign r_done = &r_col_done_q;
  // Every item converted and S4's last result written: the bank slot is no longer read.
  assign release_now = full_q && !released_q && (item_q == ItemW'(Items)) && r_done && !prev_busy_q;
  assign done = full_q && (vecs_sent_q || (vec_take && vec_last))
                && (!rec_needed || rec_taken_q || rec_take) && (released_q || release_now);

  // Control: load, convert item by item, send, free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q       <= 1'b0;
      bslot_q      <= '0;
      rd_slot_q    <= '0;
      prev_busy_q  <= 1'b0;
      released_q   <= 1'b0;
      item_q       <= '0;
      pair_q       <= '0;
      r_col_done_q <= '0;
      z_done_q     <= '0;
      vec_q        <= '0;
      vecs_sent_q  <= 1'b0;
      rec_taken_q  <= 1'b0;
    end else begin
      if (prev_done_valid_i) begin
        prev_busy_q <= 1'b0;
      end
      if (!full_q) begin
        if (prev_load_valid_i) begin
          full_q       <= 1'b1;
          bslot_q      <= prev_load_slot_i;
          rd_slot_q    <= BANK_SLOTS'(1'b1) << prev_load_slot_i;
          prev_busy_q  <= prev_load_busy_i;
          released_q   <= 1'b0;
          item_q       <= '0;
          pair_q       <= '0;
          r_col_done_q <= '0;
          z_done_q     <= '0;
          vec_q        <= '0;
          vecs_sent_q  <= 1'b0;
          rec_taken_q  <= 1'b0;
        end
      end else if (done) begin
        full_q <= 1'b0;
      end else begin
        if (item_next) begin
          item_q <= item_q + 1'b1;
          pair_q <= '0;
        end else if (r_issue) begin
          pair_q <= pair_q + 1'b1;
        end
        r_col_done_q <= r_col_done_d;
        if (z_issue) begin
          z_done_q[item_yv] <= 1'b1;
        end
        if (release_now) begin
          released_q <= 1'b1;
        end
        if (vec_take) begin
          if (vec_last) begin
            vecs_sent_q <= 1'b1;
          end else begin
            vec_q <= vec_q + 1'b1;
          end
        end
        if (rec_take) begin
          rec_taken_q <= 1'b1;
        end
      end
    end
  end

  // Header and error flag from the load; the record in the cycle R becomes complete (its last
  // vectoring was written before the last R word it feeds became final, three cycles earlier).
  always_ff @(posedge clk_i) begin
    if (!full_q && prev_load_valid_i) begin
      hdr_q <= bank_meta_i[prev_load_slot_i].hdr;
      err_q <= bank_meta_i[prev_load_slot_i].err;
    end
    if (full_q && !r_done && (r_col_done_d == '1)) begin
      rec_q <= bank_meta_i[bslot_q].rec;
    end
  end

  // R: one row pair of a column per issue through four canonical-signed-digit units.
  for (genvar e = 0; e < 2; e++) begin : gen_norm_row
    for (genvar p = 0; p < 2; p++) begin : gen_norm_part
      vtm_qr_w_t w;
      assign w = (p == 0) ? col_words[{pair_q, 1'(e)}].re : col_words[{pair_q, 1'(e)}].im;
      vtm_qr_csd #(
          .IN_W  (QR_W),
          .NSEL  (NSel),
          .CONSTS(NormConsts),
          .PC    (NormPc),
          .SHIFT (NormShift)
      ) u_csd (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (r_issue),
          .in_x_i     (w),
          .sel_i      (SelW'(hdr_q.params.modu)),
          .out_valid_o(csd_valid[e][p]),
          .out_y_o    (csd_y[e][p])
      );
    end
  end

  // Column and pair of each conversion stage (the units' own valid flags run alongside).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_a_q <= 1'b0;
      conv_b_q <= 1'b0;
    end else begin
      conv_a_q <= r_issue;
      conv_b_q <= conv_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_issue) begin
      col_a_q  <= item_col;
      pair_a_q <= pair_q;
      end_a_q  <= (pair_q == item_pair_last);
    end
    if (conv_a_q) begin
      col_b_q  <= col_a_q;
      pair_b_q <= pair_a_q;
      end_b_q  <= end_a_q;
    end
  end

  function automatic rz_t sat_rz(input norm_out_t x);
    if (x > NormOutW'(2 ** (RZ_W - 1) - 1)) begin
      return RzMax;
    end else if (x < -NormOutW'(2 ** (RZ_W - 1))) begin
      return RzMin;
    end
    return signed'(x[RZ_W-1:0]);
  endfunction

  // z = sat(rs(w, 5), 16).
  // The rounding bit enters zero-extended: unsigned' keeps every tool from extending its sign.
  function automatic rz_t conv_z(input vtm_qr_w_t w);
    logic signed [ZW-1:0] t;
    t = ZW'(w >>> QR_Z_SHIFT) + signed'(ZW'(unsigned'(w[QR_Z_SHIFT-1])));
    if (t > ZW'(2 ** (RZ_W - 1) - 1)) begin
      return RzMax;
    end else if (t < -ZW'(2 ** (RZ_W - 1))) begin
      return RzMin;
    end
    return signed'(t[RZ_W-1:0]);
  endfunction

  // Output registers: R column k, pair q two cycles after its issue (the column's rows below
  // its last pair, which no issue covers, are 0 with it), z vector v in its issue cycle; entries
  // outside the tile's NT x NT (and vectors beyond nvec) are 0.
  always_ff @(posedge clk_i) begin
    if (conv_b_q) begin
      for (int unsigned i = 0; i < NT_MAX; i++) begin
        logic [QR_ROW_W-1:0] ic;
        logic                in_range;
        ic       = QR_ROW_W'(i);
        in_range = (ic <= col_b_q) && (NT_W'(col_b_q) < hdr_q.params.nt);
        if (ic[1+:PairW] == pair_b_q) begin
          r_q[i][col_b_q].re <= in_range ? sat_rz(csd_y[i&1][0]) : RzZero;
          r_q[i][col_b_q].im <= (in_range && (ic != col_b_q)) ? sat_rz(csd_y[i&1][1]) : RzZero;
        end else if (end_b_q && (ic[1+:PairW] > pair_b_q)) begin
          r_q[i][col_b_q] <= '0;
        end
      end
    end
    if (z_issue) begin
      for (int unsigned i = 0; i < NT_MAX; i++) begin
        logic in_range;
        in_range = (i < hdr_q.params.nt);
        z_q[item_yv][i].re <= in_range ? conv_z(col_words[i].re) : RzZero;
        z_q[item_yv][i].im <= in_range ? conv_z(col_words[i].im) : RzZero;
      end
    end
  end

  // The vectors of a tile leave on consecutive cycles: the first waits until every z of the
  // tile is converted.
  always_comb begin
    z_all = 1'b1;
    for (int unsigned v = 0; v < Y_PER_TILE; v++) begin
      if ((v < hdr_q.nvec) && !z_done_q[v]) begin
        z_all = 1'b0;
      end
    end
  end

  assign qr_dist_valid_o = full_q && r_done && z_all && !vecs_sent_q;
  assign qr_dist_data_o.hdr = hdr_q;
  assign qr_dist_data_o.vec = vec_q;
  assign qr_dist_data_o.last = vec_last;
  assign qr_dist_data_o.err = err_q;
  assign qr_dist_data_o.r = r_q;
  assign qr_dist_data_o.z = z_q[vec_q[YIdxW-1:0]];
  // The record is offered with R complete, so never after the tile's first vector.
  assign qr_rep_valid_o = full_q && r_done && rec_needed && !rec_taken_q;
  // Record bits no size sets are 0 (qr_rec_mask): no flop is kept for them.
  assign qr_rep_rec_o = rec_q & RecMask;
  assign qr_rep_hdr_o = hdr_q;
  assign busy_o = full_q;
  assign tile_out_o = vec_take && (vec_q == '0);
  assign bank_release_valid_o = release_now;
  assign bank_release_slot_o = bslot_q;

  logic unused_signals;
  assign unused_signals = ^{prev_done_slot_i, csd_valid, prev_load_hdr_i};

endmodule
