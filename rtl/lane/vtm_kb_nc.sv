// vtm_kb_nc: next-child (NC) loop of one tree level (PE I of the thesis, Appendix B.4, B.5).
// Function: a register list sorted by {PED, parent rank}, one entry per parent that still has
//   children. Each cycle its head is announced as the next K-Best path, and the head's next
//   sibling, whose key the entry carries, is inserted in the same cycle together with the next
//   pair of the sorter's hand-over (pair 0 is loaded at the start, pair q in announcement cycle
//   q-1). The loop therefore holds only compare, insert and select. The sibling after the
//   carried ones is started in vtm_kb_sib and written back by parent rank one cycle later; an
//   entry carries LOOKAHEAD = 2 keys ahead, so the write is always in before it is needed.
//   An exhausted parent's entry leaves the list. The loop stops after k announcements or when
//   the list is empty; in the cycle of the last announcement the entries behind the head are
//   DP_l (the last path's sibling is not inserted) and go to the DP store.
// Latency: the first path is announced in the cycle after the start.
// Throughput: one path per cycle; a new vector starts in the cycle of the last announcement.
// Handshakes: start_i when can_start_o and the sorter offers a pair; adv_ok_i (output room,
//   from flops) gates every announcement; dp_free_i gates the last one of a DP level.
module vtm_kb_nc
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX = 16,
    parameter int unsigned LAYER = 0,    // layer whose symbol this level decides
    parameter bit          IS_IM = 1'b1  // the imaginary part (odd level) or the real part
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Start of a vector: its number, level, K, 2 d of the level's row, DP level flag
    input  logic                      start_i,
    input  logic         [ VID_W-1:0] start_vid_i,
    input  logic         [ LVL_W-1:0] start_level_i,
    input  logic         [   K_W-1:0] start_k_i,
    input  logic         [DMUL_W-1:0] start_d2_i,
    input  logic                      start_dp_i,
    output logic                      can_start_o,
    output logic                      busy_o,
    output logic                      dp_o,           // the vector in the loop is at a DP level
    // Pairwise hand-over from the sorter
    input  vtm_kb_ent_t  [       1:0] pair_i,
    input  logic                      pair_two_i,
    input  logic                      pair_last_i,
    output logic                      pair_take_o,
    // Announcements
    input  logic                      adv_ok_i,
    output logic                      ann_valid_o,
    output vtm_lane_kb_t              ann_o,
    // Discarded paths of the level, in key order, at the last announcement
    input  logic                      dp_free_i,
    output logic                      dp_load_o,
    output vtm_path_t    [ K_MAX-2:0] dp_path_o,
    output logic         [RANK_W-1:0] dp_cnt_o
);

  localparam int unsigned NIN = K_MAX + 2;  // merge inputs: list entries 1.., sibling, pair
  localparam int unsigned PW = $clog2(NIN + 1);
  localparam int unsigned CW = KCNT_W;

  if ((K_MAX < 2) || (K_MAX > K_LIMIT)) begin : gen_k_check
    $error("vtm_kb_nc: K_MAX must be 2 .. K_LIMIT");
  end
  if (LAYER >= NT_MAX) begin : gen_layer_check
    $error("vtm_kb_nc: LAYER must be below NT_MAX");
  end

  // The path of an entry's current child: the parent's symbols plus this level's symbol.
  function automatic vtm_path_t ent_path(logic [PED_W-1:0] ped, vtm_sym_t sym, vtm_path_sym_t path);
    vtm_path_t p;
    p.ped = ped;
    p.sym = path;
    if (IS_IM) begin
      p.sym[LAYER].im = sym;
    end else begin
      p.sym[LAYER].re = sym;
    end
    return p;
  endfunction

  // The sibling unit's result fills the entry's first pending lookahead slot.
  function automatic vtm_kb_ent_t ent_write(vtm_kb_ent_t e, logic e_valid, logic wr,
                                            logic [RANK_W-1:0] rank, logic [PED_W-1:0] ped);
    vtm_kb_ent_t o;
    o = e;
    if (wr && e_valid && (e.rank == rank)) begin
      if (e.la[0].st == LA_PEND) begin
        o.la[0].st  = LA_KNOWN;
        o.la[0].ped = ped;
      end else if (e.la[1].st == LA_PEND) begin
        o.la[1].st  = LA_KNOWN;
        o.la[1].ped = ped;
      end
    end
    return o;
  endfunction

  // The list: entries 0 .. n_q-1 are valid and sorted; list_q[0] is the head.
  vtm_kb_ent_t [ K_MAX-1:0] list_q;
  vtm_kb_ent_t [ K_MAX-1:0] list_d;
  vtm_kb_ent_t [ K_MAX-1:0] list_w;  // the list with the sibling write applied
  logic        [    CW-1:0] n_q;
  logic        [    CW-1:0] n_d;
  logic                     run_q;
  logic                     ho_q;  // hand-over pairs still to come
  logic        [   K_W-1:0] ann_cnt_q;
  logic        [ VID_W-1:0] vid_q;
  logic        [ LVL_W-1:0] level_q;
  logic        [   K_W-1:0] k_q;
  logic        [DMUL_W-1:0] d2_q;
  logic                     dp_q;

  vtm_kb_ent_t              head;
  logic                     head_valid;
  vtm_kb_ent_t              repl;  // head's next sibling, the sibling write applied
  logic                     repl_ok;
  logic                     repl_valid;
  logic                     ann;
  logic                     last;
  logic                     take;
  logic                     sib_start;
  logic                     wr_valid;
  logic        [RANK_W-1:0] wr_rank;
  logic        [ PED_W-1:0] wr_ped;

  assign head       = list_q[0];
  assign head_valid = (n_q != '0);
  assign repl_ok    = (head.la[0].st == LA_KNOWN);

  // ---------------------------------------------------------------------------------------------
  // Announcement. The last one: k reached, or nothing is left behind it (no entry, no sibling,
  // no pair to come). The last one of a DP level waits for the DP store.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic empty_after;
    empty_after = (n_q <= CW'(1'b1)) & ~repl_ok & ~ho_q;
    last        = (ann_cnt_q == (k_q - K_W'(1'b1))) | empty_after;
    ann         = run_q & head_valid & adv_ok_i & ~(last & dp_q & ~dp_free_i);
  end

  assign take        = start_i | (ann & ho_q);
  assign pair_take_o = take;
  assign sib_start   = ann & ~last & head.nx_valid;
  assign repl_valid  = repl_ok & ~last;

  vtm_kb_sib u_sib (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (sib_start),
      .start_rank_i   (head.rank),
      .start_ped_par_i(head.ped_par),
      .start_u_i      (head.u_next),
      .wr_valid_o     (wr_valid),
      .wr_rank_o      (wr_rank),
      .wr_ped_o       (wr_ped)
  );

  // ---------------------------------------------------------------------------------------------
  // The head's next sibling: its carried child moves up, the child at the frontier becomes
  // pending (started in vtm_kb_sib this cycle) and the frontier moves one SE step.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    vtm_kb_ent_t       r;
    logic        [1:0] pick;
    logic              aw;
    vtm_sym_t          two;
    pick         = kb_se_pick(head.se.side_aw, head.se.left_tw, head.se.left_aw);
    aw           = pick[0];
    two          = vtm_sym_t'(2);
    r            = head;
    r.ped        = head.la[0].ped;
    r.sym        = head.la[0].sym;
    r.la[0]      = head.la[1];
    r.la[1].st   = head.nx_valid ? LA_PEND : LA_NONE;
    r.la[1].ped  = '0;
    r.la[1].sym  = head.nx_sym;
    r.nx_valid   = head.nx_valid & pick[1];
    r.nx_sym     = aw ? head.se.sym_aw : head.se.sym_tw;
    r.u_next     = kb_sat_u(aw ? head.se.mag_aw : head.se.mag_tw);
    r.se.side_aw = ~aw;
    if (aw) begin
      r.se.sym_aw  = head.se.tw_up ? (head.se.sym_aw - two) : (head.se.sym_aw + two);
      r.se.mag_aw  = head.se.mag_aw + MAG_W'(d2_q);
      r.se.left_aw = head.se.left_aw - LEFT_W'(1'b1);
    end else begin
      r.se.sym_tw  = head.se.tw_up ? (head.se.sym_tw + two) : (head.se.sym_tw - two);
      r.se.mag_tw  = head.se.mag_tw + MAG_W'(d2_q);
      r.se.left_tw = head.se.left_tw - LEFT_W'(1'b1);
    end
    repl = ent_write(r, repl_valid, wr_valid, wr_rank, wr_ped);
  end

  always_comb begin
    for (int unsigned j = 0; j < K_MAX; j++) begin
      list_w[j] = ent_write(list_q[j], CW'(j) < n_q, wr_valid, wr_rank, wr_ped);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Merge: list entries 1 .. K_MAX-1, the sibling and the pair, each placed at the number of
  // valid inputs with a smaller key (all keys differ). Entry i can only move to i-1 .. i+2.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned XR = K_MAX - 1;  // merge input of the sibling
  localparam int unsigned XP0 = K_MAX;  // merge inputs of the pair
  localparam int unsigned XP1 = K_MAX + 1;

  vtm_kb_ent_t [  NIN-1:0]         mrg_in;
  logic        [  NIN-1:0]         mrg_v;
  logic        [  NIN-1:0][PW-1:0] mrg_pos;
  vtm_kb_ent_t [K_MAX-1:0]         merged;
  logic        [   CW-1:0]         n_merged;

  always_comb begin
    for (int unsigned i = 0; i < K_MAX - 1; i++) begin
      mrg_in[i] = list_w[i+1];
      mrg_v[i]  = CW'(i + 1) < n_q;
    end
    mrg_in[XR]  = repl;
    mrg_v[XR]   = repl_valid;
    mrg_in[XP0] = pair_i[0];
    mrg_v[XP0]  = ho_q;
    mrg_in[XP1] = pair_i[1];
    mrg_v[XP1]  = ho_q & pair_two_i;
  end

  // Positions: the list part is sorted and pair entry 0 is before entry 1, so only the
  // comparisons with the three new inputs are needed. lt_r[x]: input x is before the sibling
  // (an invalid input is after every valid one).
  always_comb begin
    logic [NIN-1:0] lt_r;
    logic [NIN-1:0] lt_p0;
    logic [NIN-1:0] lt_p1;
    for (int unsigned x = 0; x < NIN; x++) begin
      lt_r[x] = kb_key_lt(mrg_v[x], {mrg_in[x].ped, mrg_in[x].rank}, mrg_v[XR],
                          {mrg_in[XR].ped, mrg_in[XR].rank});
      lt_p0[x] = kb_key_lt(mrg_v[x], {mrg_in[x].ped, mrg_in[x].rank}, mrg_v[XP0],
                           {mrg_in[XP0].ped, mrg_in[XP0].rank});
      lt_p1[x] = kb_key_lt(mrg_v[x], {mrg_in[x].ped, mrg_in[x].rank}, mrg_v[XP1],
                           {mrg_in[XP1].ped, mrg_in[XP1].rank});
    end
    // A valid list input keeps its place plus one for each valid new input before it.
    for (int unsigned i = 0; i < K_MAX - 1; i++) begin
      mrg_pos[i] = PW'(i) + PW'(!lt_r[i]) + PW'(!lt_p0[i]) + PW'(!lt_p1[i]);
    end
    // A new input goes after every input with a smaller key (its own comparison is 0).
    mrg_pos[XR]  = '0;
    mrg_pos[XP0] = '0;
    mrg_pos[XP1] = '0;
    for (int unsigned x = 0; x < NIN; x++) begin
      mrg_pos[XR]  = mrg_pos[XR] + PW'(lt_r[x]);
      mrg_pos[XP0] = mrg_pos[XP0] + PW'(lt_p0[x]);
      mrg_pos[XP1] = mrg_pos[XP1] + PW'(lt_p1[x]);
    end
  end

  always_comb begin
    n_merged = '0;
    for (int unsigned x = 0; x < NIN; x++) begin
      n_merged = n_merged + CW'(mrg_v[x]);
    end
    for (int unsigned j = 0; j < K_MAX; j++) begin
      merged[j] = '0;
      for (int unsigned x = 0; x < NIN; x++) begin
        // List input x lands in x .. x+3; the new inputs anywhere.
        if ((x >= XR) || ((j >= x) && (j <= x + 3))) begin
          if (mrg_v[x] && (mrg_pos[x] == PW'(j))) begin
            merged[j] = merged[j] | mrg_in[x];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next list: pair 0 at a start, the merge after an announcement, else the held list.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    if (start_i) begin
      list_d    = list_w;
      list_d[0] = pair_i[0];
      list_d[1] = pair_i[1];
      n_d       = pair_two_i ? CW'(2'd2) : CW'(1'b1);
    end else if (ann) begin
      list_d = merged;
      n_d    = n_merged;
    end else begin
      list_d = list_w;
      n_d    = n_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      ho_q      <= 1'b0;
      ann_cnt_q <= '0;
      n_q       <= '0;
    end else begin
      n_q <= n_d;
      if (start_i) begin
        run_q     <= 1'b1;
        ho_q      <= ~pair_last_i;
        ann_cnt_q <= '0;
      end else if (ann) begin
        run_q     <= ~last;
        ann_cnt_q <= ann_cnt_q + K_W'(1'b1);
        if (ho_q) begin
          ho_q <= ~pair_last_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i || ann || wr_valid) begin
      list_q <= list_d;
    end
    if (start_i) begin
      vid_q   <= start_vid_i;
      level_q <= start_level_i;
      k_q     <= start_k_i;
      d2_q    <= start_d2_i;
      dp_q    <= start_dp_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned j = 0; j < K_MAX - 1; j++) begin
      dp_path_o[j] = ent_path(merged[j].ped, merged[j].sym, merged[j].path);
    end
    dp_cnt_o     = RANK_W'(n_merged);
    ann_o.vid    = vid_q;
    ann_o.level  = level_q;
    ann_o.rank   = RANK_W'(ann_cnt_q);
    ann_o.last   = last;
    ann_o.dp_cnt = last ? RANK_W'(n_merged) : '0;
    ann_o.path   = ent_path(head.ped, head.sym, head.path);
  end

  assign ann_valid_o = ann;
  assign dp_load_o   = ann & last & dp_q;
  assign can_start_o = ~run_q | (ann & last);
  assign busy_o      = run_q;
  assign dp_o        = dp_q;

endmodule
