// vtm_rep_pipe: the pipeline of the rotation replay: every pass of the pass table in order and
//   the z stage, for one vector issued every REP_BEATS cycles or more.
// Function: serializer; processor A (vtm_rep_rot2d: IM 0); turn to parts; processor R
//   (vtm_rep_rotre: RE 0); turn back, where row 0 is final; processor B (vtm_rep_rot2d: IM 1);
//   turn, delay; processor R (RE 1); turn back, row 1 final; processor C (vtm_rep_rot2d: IM 2);
//   turn, delay; processor C (RE 2); turn back, row 2 final; delay; processor B (IM 3), row 3
//   final; the z stage (vtm_rep_zcol). The delays are those of the schedule (vtm_rep_pkg; 0 to
//   3 cycles). Each pass reads its slice of the direction store (vtm_rep_imdir,
//   vtm_rep_redir) once per vector and passes words unchanged where the record's size has no
//   such pass and the words reach z. A shared processor takes the beat of whichever of its two
//   inputs is valid and marks it in the tag's sel, by which its result goes on; the schedule
//   of vtm_rep_pkg puts the two passes on disjoint cycles of the 4-cycle grid on which the
//   issue places every vector inside.
// Latency: REP_LATENCY (113) cycles from issue_i to done_o. One vector per REP_BEATS cycles.
// Handshakes: issue_i only with ready_o high, on the grid (vtm_rot_replay); no stall.
module vtm_rep_pipe
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter  int unsigned REC_DEPTH = 8,
    localparam int unsigned RecAW     = $clog2(REC_DEPTH)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Record write (direction store)
    input  logic                     rec_we_i,
    input  logic        [ RecAW-1:0] rec_waddr_i,
    input  vtm_dirrec_t              rec_i,
    // Vector in
    output logic                     ready_o,
    input  logic                     issue_i,
    input  logic        [ REC_W-1:0] issue_rec_i,
    input  vtm_sample_t [NR_MAX-1:0] issue_y_i,
    // Completed vector
    output logic                     done_o,
    output vtm_zvec_t                done_z_o
);

  localparam int unsigned TagW = unsigned'($bits(vtm_rep_tag_t));
  localparam int unsigned ReDirW = REP_RE_STAGES * QR_RE_DIRS;

  // Serializer and processor A (IM 0).
  logic            ser_valid;
  vtm_rep_tag_t    ser_tag;
  vtm_qr_cw_t      ser_row;
  vtm_rep_im_ent_t ent_im0;
  logic            pa_valid;
  vtm_qr_cw_t      pa_row;
  vtm_rep_tag_t    pa_tag;

  vtm_rep_ser u_ser (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ready_o    (ready_o),
      .issue_i    (issue_i),
      .issue_rec_i(issue_rec_i),
      .issue_y_i  (issue_y_i),
      .out_valid_o(ser_valid),
      .out_tag_o  (ser_tag),
      .out_row_o  (ser_row)
  );

  vtm_rep_imdir #(
      .J        (0),
      .REC_DEPTH(REC_DEPTH)
  ) u_dir_im0 (
      .clk_i      (clk_i),
      .rec_we_i   (rec_we_i),
      .rec_waddr_i(rec_waddr_i),
      .rec_i      (rec_i),
      .pre_i      (issue_i),
      .pre_rec_i  (issue_rec_i),
      .beat_i     (ser_tag.beat),
      .ent_o      (ent_im0)
  );

  vtm_rep_rot2d #(
      .TAG_W(TagW),
      .IDLE (1'b0)
  ) u_pa (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ser_valid),
      .in_act_i   (ent_im0.act),
      .in_coarse_i(ent_im0.coarse),
      .in_dir_i   (ent_im0.dir),
      .in_x_i     (ser_row.re),
      .in_y_i     (ser_row.im),
      .in_tag_i   (ser_tag),
      .out_valid_o(pa_valid),
      .out_x_o    (pa_row.re),
      .out_y_o    (pa_row.im),
      .out_tag_o  (pa_tag)
  );

  // Turn to parts for RE 0, its store slice.
  logic                             ta_valid;
  vtm_rep_tag_t                     ta_tag;
  vtm_rep_part_t                    ta_part;
  logic                             ta_pre;
  logic             [    REC_W-1:0] ta_pre_rec;
  vtm_rep_re_mode_e                 mode_re0;
  logic             [   ReDirW-1:0] dir_re0;
  vtm_rep_re_dir_t  [REC_DEPTH-1:0] tab_re0;

  vtm_rep_turn_rp #(
      .FIRST(0)
  ) u_turn_re0 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pa_valid),
      .in_tag_i   (pa_tag),
      .in_row_i   (pa_row),
      .pre_o      (ta_pre),
      .pre_rec_o  (ta_pre_rec),
      .out_valid_o(ta_valid),
      .out_tag_o  (ta_tag),
      .out_part_o (ta_part)
  );

  vtm_rep_redir #(
      .J        (0),
      .TWO_D    (1'b0),
      .REC_DEPTH(REC_DEPTH)
  ) u_dir_re0 (
      .clk_i      (clk_i),
      .rec_we_i   (rec_we_i),
      .rec_waddr_i(rec_waddr_i),
      .rec_i      (rec_i),
      .pre_i      (ta_pre),
      .pre_rec_i  (ta_pre_rec),
      .mode_o     (mode_re0),
      .dir_o      (dir_re0),
      .tab_o      (tab_re0)
  );

  // RE 1's part beats (rows 1 .. 3, from processor B through a turn and a delay) and its store.
  logic                             db_valid;
  vtm_rep_tag_t                     db_tag;
  vtm_rep_part_t                    db_part;
  logic                             db_pre;
  logic             [    REC_W-1:0] db_pre_rec;
  vtm_rep_re_mode_e                 mode_re1;
  logic             [   ReDirW-1:0] dir_re1;
  vtm_rep_re_dir_t  [REC_DEPTH-1:0] tab_re1;

  vtm_rep_redir #(
      .J        (1),
      .TWO_D    (1'b0),
      .REC_DEPTH(REC_DEPTH)
  ) u_dir_re1 (
      .clk_i      (clk_i),
      .rec_we_i   (rec_we_i),
      .rec_waddr_i(rec_waddr_i),
      .rec_i      (rec_i),
      .pre_i      (db_pre),
      .pre_rec_i  (db_pre_rec),
      .mode_o     (mode_re1),
      .dir_o      (dir_re1),
      .tab_o      (tab_re1)
  );

  // Processor R: RE 0 (sel 0, rows 0 .. 3 on lanes 0 .. 3) and RE 1 (sel 1, rows 1 .. 3 on
  // lanes 0 .. 2; lane 3 idle, unchanged by a Householder 3D or 2D operation).
  logic                          pr_in_valid;
  vtm_rep_re_mode_e              pr_in_mode;
  logic             [       2:0] pr_in_dir0;
  vtm_qr_w_t        [NR_MAX-1:0] pr_in_x;
  vtm_rep_tag_t                  pr_in_tag;
  logic                          pr_valid;
  vtm_qr_w_t        [NR_MAX-1:0] pr_x;
  vtm_rep_tag_t                  pr_tag;

  always_comb begin
    pr_in_valid   = ta_valid | db_valid;
    pr_in_tag     = ta_tag;
    pr_in_tag.sel = 1'b0;
    pr_in_mode    = mode_re0;
    pr_in_dir0    = dir_re0[2:0];
    pr_in_x       = ta_part;
    if (db_valid) begin
      pr_in_tag     = db_tag;
      pr_in_tag.sel = 1'b1;
      pr_in_mode    = mode_re1;
      pr_in_dir0    = dir_re1[2:0];
      pr_in_x       = '0;
      for (int unsigned k = 0; k < NR_MAX - 1; k++) begin
        pr_in_x[k] = db_part[k+1];
      end
    end
  end

  vtm_rep_rotre #(
      .TAG_W    (TagW),
      .REC_DEPTH(REC_DEPTH)
  ) u_pr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pr_in_valid),
      .in_mode_i  (pr_in_mode),
      .in_dir0_i  (pr_in_dir0),
      .in_sel_i   (pr_in_tag.sel),
      .in_rec_i   (pr_in_tag.rec[RecAW-1:0]),
      .in_x_i     (pr_in_x),
      .in_tag_i   (pr_in_tag),
      .in_tab_i   ({tab_re1, tab_re0}),
      .out_valid_o(pr_valid),
      .out_x_o    (pr_x),
      .out_tag_o  (pr_tag)
  );

  // Processor R's results by pass, as parts in row order.
  logic          re0_valid;
  logic          re1_valid;
  vtm_rep_part_t re1_part;

  assign re0_valid = pr_valid && !pr_tag.sel;
  assign re1_valid = pr_valid && pr_tag.sel;

  always_comb begin
    re1_part = '0;
    for (int unsigned r = 1; r < NR_MAX; r++) begin
      re1_part[r] = pr_x[r-1];
    end
  end

  // Turn back after RE 0: row 0 final, rows 1 .. 3 to IM 1.
  logic                     fin0_valid;
  logic         [REC_W-1:0] fin0_rec;
  vtm_qr_cw_t               fin0_row;
  logic                     ta0_pre;
  logic         [REC_W-1:0] ta0_pre_rec;
  logic                     ta0_valid;
  vtm_rep_tag_t             ta0_tag;
  vtm_qr_cw_t               ta0_row;
  logic                     tb0_pre;
  logic         [REC_W-1:0] tb0_pre_rec;
  logic                     tb0_valid;
  vtm_rep_tag_t             tb0_tag;
  vtm_qr_cw_t               tb0_row;

  vtm_rep_turn_pr #(
      .FIRST(1)
  ) u_back_re0 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (re0_valid),
      .in_tag_i   (pr_tag),
      .in_part_i  (pr_x),
      .fin_valid_o(fin0_valid),
      .fin_rec_o  (fin0_rec),
      .fin_row_o  (fin0_row),
      .pre_o      (ta0_pre),
      .pre_rec_o  (ta0_pre_rec),
      .out_valid_o(ta0_valid),
      .out_tag_o  (ta0_tag),
      .out_row_o  (ta0_row)
  );

  // Rows 1 .. 3 to IM 1, delayed onto the schedule's cycles.
  vtm_rep_dly #(
      .DELAY     (REP_D_IM1),
      .data_t    (vtm_qr_cw_t),
      .FIRST_BEAT(REP_BEAT_W'(1))
  ) u_dly_im1 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (ta0_valid),
      .in_tag_i    (ta0_tag),
      .in_data_i   (ta0_row),
      .in_pre_i    (ta0_pre),
      .in_pre_rec_i(ta0_pre_rec),
      .pre_o       (tb0_pre),
      .pre_rec_o   (tb0_pre_rec),
      .out_valid_o (tb0_valid),
      .out_tag_o   (tb0_tag),
      .out_data_o  (tb0_row)
  );

  // Turn back after RE 1: row 1 final, rows 2, 3 to IM 2.
  logic                     fin1_valid;
  logic         [REC_W-1:0] fin1_rec;
  vtm_qr_cw_t               fin1_row;
  logic                     tb1_pre;
  logic         [REC_W-1:0] tb1_pre_rec;
  logic                     tb1_valid;
  vtm_rep_tag_t             tb1_tag;
  vtm_qr_cw_t               tb1_row;

  vtm_rep_turn_pr #(
      .FIRST(2)
  ) u_back_re1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (re1_valid),
      .in_tag_i   (pr_tag),
      .in_part_i  (re1_part),
      .fin_valid_o(fin1_valid),
      .fin_rec_o  (fin1_rec),
      .fin_row_o  (fin1_row),
      .pre_o      (tb1_pre),
      .pre_rec_o  (tb1_pre_rec),
      .out_valid_o(tb1_valid),
      .out_tag_o  (tb1_tag),
      .out_row_o  (tb1_row)
  );

  // IM 3's row beat (row 3, from RE 2's turn back through a delay), IM 1's and IM 3's slices.
  logic                        dd_valid;
  vtm_rep_tag_t                dd_tag;
  vtm_qr_cw_t                  dd_row;
  logic                        dd_pre;
  logic            [REC_W-1:0] dd_pre_rec;
  vtm_rep_im_ent_t             ent_im1;
  vtm_rep_im_ent_t             ent_im3;

  vtm_rep_imdir #(
      .J        (1),
      .REC_DEPTH(REC_DEPTH)
  ) u_dir_im1 (
      .clk_i      (clk_i),
      .rec_we_i   (rec_we_i),
      .rec_waddr_i(rec_waddr_i),
      .rec_i      (rec_i),
      .pre_i      (tb0_pre),
      .pre_rec_i  (tb0_pre_rec),
      .beat_i     (tb0_tag.beat),
      .ent_o      (ent_im1)
  );

  vtm_rep_imdir #(
      .J        (3),
      .REC_DEPTH(REC_DEPTH)
  ) u_dir_im3 (
      .clk_i      (clk_i),
      .rec_we_i   (rec_we_i),
      .rec_waddr_i(rec_waddr_i),
      .rec_i      (rec_i),
      .pre_i      (dd_pre),
      .pre_rec_i  (dd_pre_rec),
      .beat_i     (dd_tag.beat),
      .ent_o      (ent_im3)
  );

  // Processor B: IM 1 (sel 0, rows 1 .. 3) and IM 3 (sel 1, row 3).
  logic            pb_in_valid;
  vtm_rep_im_ent_t pb_in_ent;
  vtm_qr_cw_t      pb_in_row;
  vtm_rep_tag_t    pb_in_tag;
  logic            pb_valid;
  vtm_qr_cw_t      pb_row;
  vtm_rep_tag_t    pb_tag;

  always_comb begin
    pb_in_valid   = tb0_valid | dd_valid;
    pb_in_tag     = tb0_tag;
    pb_in_tag.sel = 1'b0;
    pb_in_ent     = ent_im1;
    pb_in_row     = tb0_row;
    if (dd_valid) begin
      pb_in_tag     = dd_tag;
      pb_in_tag.sel = 1'b1;
      pb_in_ent     = ent_im3;
      pb_in_row     = dd_row;
    end
  end

  vtm_rep_rot2d #(
      .TAG_W(TagW),
      .IDLE (1'b0)
  ) u_pb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pb_in_valid),
      .in_act_i   (pb_in_ent.act),
      .in_coarse_i(pb_in_ent.coarse),
      .in_dir_i   (pb_in_ent.dir),
      .in_x_i     (pb_in_row.re),
      .in_y_i     (pb_in_row.im),
      .in_tag_i   (pb_in_tag),
      .out_valid_o(pb_valid),
      .out_x_o    (pb_row.re),
      .out_y_o    (pb_row.im),
      .out_tag_o  (pb_tag)
  );

  // IM 1's rows to RE 1: turn, delay onto RE 1's cycles.
  logic                      tr1_valid;
  vtm_rep_tag_t              tr1_tag;
  vtm_rep_part_t             tr1_part;
  logic                      tr1_pre;
  logic          [REC_W-1:0] tr1_pre_rec;

  vtm_rep_turn_rp #(
      .FIRST(1)
  ) u_turn_re1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pb_valid && !pb_tag.sel),
      .in_tag_i   (pb_tag),
      .in_row_i   (pb_row),
      .pre_o      (tr1_pre),
      .pre_rec_o  (tr1_pre_rec),
      .out_valid_o(tr1_valid),
      .out_tag_o  (tr1_tag),
      .out_part_o (tr1_part)
  );

  vtm_rep_dly #(
      .DELAY     (REP_D_RE1),
      .data_t    (vtm_rep_part_t),
      .FIRST_BEAT(REP_PART_RE)
  ) u_dly_re1 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (tr1_valid),
      .in_tag_i    (tr1_tag),
      .in_data_i   (tr1_part),
      .in_pre_i    (tr1_pre),
      .in_pre_rec_i(tr1_pre_rec),
      .pre_o       (db_pre),
      .pre_rec_o   (db_pre_rec),
      .out_valid_o (db_valid),
      .out_tag_o   (db_tag),
      .out_data_o  (db_part)
  );

  // Row 3 after IM 3: final.
  logic       fin3_valid;
  vtm_qr_cw_t fin3_row;

  assign fin3_valid = pb_valid && pb_tag.sel;
  assign fin3_row   = pb_row;

  // IM 2's slice and RE 2's (2D, from processor C's own IM 2 results through a turn and a
  // delay).
  vtm_rep_im_ent_t                       ent_im2;
  logic                                  dc_valid;
  vtm_rep_tag_t                          dc_tag;
  vtm_rep_part_t                         dc_part;
  logic                                  dc_pre;
  logic             [         REC_W-1:0] dc_pre_rec;
  vtm_rep_re_mode_e                      mode_re2;
  vtm_rep_re_dir_t  [     REC_DEPTH-1:0] tab_re2;
  logic             [CORDIC_2D_ITER-1:0] dir_re2;

  vtm_rep_imdir #(
      .J        (2),
      .REC_DEPTH(REC_DEPTH)
  ) u_dir_im2 (
      .clk_i      (clk_i),
      .rec_we_i   (rec_we_i),
      .rec_waddr_i(rec_waddr_i),
      .rec_i      (rec_i),
      .pre_i      (tb1_pre),
      .pre_rec_i  (tb1_pre_rec),
      .beat_i     (tb1_tag.beat),
      .ent_o      (ent_im2)
  );

  vtm_rep_redir #(
      .J        (2),
      .TWO_D    (1'b1),
      .REC_DEPTH(REC_DEPTH)
  ) u_dir_re2 (
      .clk_i      (clk_i),
      .rec_we_i   (rec_we_i),
      .rec_waddr_i(rec_waddr_i),
      .rec_i      (rec_i),
      .pre_i      (dc_pre),
      .pre_rec_i  (dc_pre_rec),
      .mode_o     (mode_re2),
      .dir_o      (dir_re2),
      .tab_o      (tab_re2)
  );

  // Processor C: IM 2 (sel 0, rows 2, 3) and RE 2 (sel 1, the pair (row 2, row 3) of each part).
  logic                              pc_in_valid;
  logic                              pc_in_act;
  logic                              pc_in_coarse;
  logic         [CORDIC_2D_ITER-1:0] pc_in_dir;
  vtm_qr_w_t                         pc_in_x;
  vtm_qr_w_t                         pc_in_y;
  vtm_rep_tag_t                      pc_in_tag;
  logic                              pc_valid;
  vtm_qr_w_t                         pc_x;
  vtm_qr_w_t                         pc_y;
  vtm_rep_tag_t                      pc_tag;

  always_comb begin
    pc_in_valid   = tb1_valid | dc_valid;
    pc_in_tag     = tb1_tag;
    pc_in_tag.sel = 1'b0;
    pc_in_act     = ent_im2.act;
    pc_in_coarse  = ent_im2.coarse;
    pc_in_dir     = ent_im2.dir;
    pc_in_x       = tb1_row.re;
    pc_in_y       = tb1_row.im;
    if (dc_valid) begin
      pc_in_tag     = dc_tag;
      pc_in_tag.sel = 1'b1;
      pc_in_act     = (mode_re2 == REP_RE_2D);
      pc_in_coarse  = 1'b0;
      pc_in_dir     = dir_re2;
      pc_in_x       = dc_part[2];
      pc_in_y       = dc_part[3];
    end
  end

  vtm_rep_rot2d #(
      .TAG_W(TagW)
  ) u_pc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pc_in_valid),
      .in_act_i   (pc_in_act),
      .in_coarse_i(pc_in_coarse),
      .in_dir_i   (pc_in_dir),
      .in_x_i     (pc_in_x),
      .in_y_i     (pc_in_y),
      .in_tag_i   (pc_in_tag),
      .out_valid_o(pc_valid),
      .out_x_o    (pc_x),
      .out_y_o    (pc_y),
      .out_tag_o  (pc_tag)
  );

  // IM 2's rows to RE 2: turn, delay onto RE 2's cycles.
  vtm_qr_cw_t                pc_row;
  vtm_rep_part_t             pc_part;
  logic                      tr2_valid;
  vtm_rep_tag_t              tr2_tag;
  vtm_rep_part_t             tr2_part;
  logic                      tr2_pre;
  logic          [REC_W-1:0] tr2_pre_rec;

  assign pc_row.re = pc_x;
  assign pc_row.im = pc_y;

  always_comb begin
    pc_part    = '0;
    pc_part[2] = pc_x;
    pc_part[3] = pc_y;
  end

  vtm_rep_turn_rp #(
      .FIRST(2)
  ) u_turn_re2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pc_valid && !pc_tag.sel),
      .in_tag_i   (pc_tag),
      .in_row_i   (pc_row),
      .pre_o      (tr2_pre),
      .pre_rec_o  (tr2_pre_rec),
      .out_valid_o(tr2_valid),
      .out_tag_o  (tr2_tag),
      .out_part_o (tr2_part)
  );

  vtm_rep_dly #(
      .DELAY     (REP_D_RE2),
      .data_t    (vtm_rep_part_t),
      .FIRST_BEAT(REP_PART_RE)
  ) u_dly_re2 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (tr2_valid),
      .in_tag_i    (tr2_tag),
      .in_data_i   (tr2_part),
      .in_pre_i    (tr2_pre),
      .in_pre_rec_i(tr2_pre_rec),
      .pre_o       (dc_pre),
      .pre_rec_o   (dc_pre_rec),
      .out_valid_o (dc_valid),
      .out_tag_o   (dc_tag),
      .out_data_o  (dc_part)
  );

  // Turn back after RE 2: row 2 final, row 3 through a delay onto IM 3's cycle.
  logic                     fin2_valid;
  logic         [REC_W-1:0] fin2_rec;
  vtm_qr_cw_t               fin2_row;
  logic                     tb2_pre;
  logic         [REC_W-1:0] tb2_pre_rec;
  logic                     tb2_valid;
  vtm_rep_tag_t             tb2_tag;
  vtm_qr_cw_t               tb2_row;

  vtm_rep_turn_pr #(
      .FIRST(3)
  ) u_back_re2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pc_valid && pc_tag.sel),
      .in_tag_i   (pc_tag),
      .in_part_i  (pc_part),
      .fin_valid_o(fin2_valid),
      .fin_rec_o  (fin2_rec),
      .fin_row_o  (fin2_row),
      .pre_o      (tb2_pre),
      .pre_rec_o  (tb2_pre_rec),
      .out_valid_o(tb2_valid),
      .out_tag_o  (tb2_tag),
      .out_row_o  (tb2_row)
  );

  vtm_rep_dly #(
      .DELAY     (REP_D_IM3),
      .data_t    (vtm_qr_cw_t),
      .FIRST_BEAT(REP_BEAT_LAST)
  ) u_dly_im3 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (tb2_valid),
      .in_tag_i    (tb2_tag),
      .in_data_i   (tb2_row),
      .in_pre_i    (tb2_pre),
      .in_pre_rec_i(tb2_pre_rec),
      .pre_o       (dd_pre),
      .pre_rec_o   (dd_pre_rec),
      .out_valid_o (dd_valid),
      .out_tag_o   (dd_tag),
      .out_data_o  (dd_row)
  );

  // z stage.
  vtm_rep_zcol #(
      .REC_DEPTH(REC_DEPTH)
  ) u_zcol (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rec_we_i    (rec_we_i),
      .rec_waddr_i (rec_waddr_i),
      .rec_i       (rec_i),
      .nt_pre_i    (fin3_valid),
      .nt_pre_rec_i(pb_tag.rec),
      .fin0_valid_i(fin0_valid),
      .fin0_row_i  (fin0_row),
      .fin1_valid_i(fin1_valid),
      .fin1_row_i  (fin1_row),
      .fin2_valid_i(fin2_valid),
      .fin2_row_i  (fin2_row),
      .fin3_valid_i(fin3_valid),
      .fin3_row_i  (fin3_row),
      .done_o      (done_o),
      .done_z_o    (done_z_o)
  );


  // The finished rows' entries are not needed (nt waits with row 0); RE 2's parts hold rows 2
  // and 3 only.
  logic unused_pipe;
  assign unused_pipe = ^{fin0_rec, fin1_rec, fin2_rec, dc_part[1:0], dir_re0, dir_re1, tab_re2};

endmodule
