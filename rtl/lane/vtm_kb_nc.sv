// vtm_kb_nc: next-child (NC) loop of one tree level (PE I of the thesis, Appendix B.4, B.5).
// Function: a register list of keys {PED, parent rank}, sorted, one entry per parent that still
//   has children; each entry names the parent's slot in a payload table (its symbols and PED,
//   the current child's symbol, the next children with their keys, the SE frontier). The
//   sorter's pairs come in at the start and one per announcement: with SLOT_CP their payloads
//   are copied slot by slot from the sorter's table into the same slots here (no read by slot),
//   else pair q goes to slots 2q and 2q+1. Each cycle the head is announced and its next
//   sibling (key carried in the head's payload) is merged with the pair; the merge moves keys
//   only. The head's payload sits in a register of its own, loaded with list entry 1's slot
//   read from the table or with the sibling (A's head at a start), so no table read is in series
//   with the loop. The sibling after the carried ones is started in vtm_kb_sib and written back
//   by slot one cycle later (LOOKAHEAD = 2 keys ahead). The loop stops after k announcements or
//   when the list is empty; in the cycle of the last announcement the entries behind the head
//   (keys and slots) and the symbols of every slot go to the DP store as DP_l.
// Latency: the first path is announced in the cycle after the start.
// Throughput: one path per cycle; a new vector starts in the cycle of the last announcement.
// Handshakes: start_i when can_start_o and the sorter offers a pair; adv_ok_i (output room,
//   from flops) gates every announcement; dp_free_i gates the last one of a DP level.
module vtm_kb_nc
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX = 16,
    parameter int unsigned LAYER = 0,  // layer whose symbol this level decides
    parameter bit IS_IM = 1'b1,  // the imaginary part (odd level) or the real part
    // Hand-over by slot: the pair brings keys and the sorter's slots, the payloads are copied
    // slot by slot from the sorter's table (tab_i), the first head's from hd_pl_i; 0: the
    // pair brings its payloads, pair q goes to slots 2q and 2q+1.
    parameter bit SLOT_CP = 1'b0,
    // Parent symbols not decided at this level (the low PSYM_LO of the path): not kept
    parameter int unsigned PSYM_LO = 0,
    // Payload table slots: the sorter's K_MAX + 2, or two per hand-over pair
    localparam int unsigned NSL = SLOT_CP ? (K_MAX + 2) : (2 * ((K_MAX + 1) / 2))
) (
    input logic clk_i,
    input logic rst_ni,
    // Start of a vector: its number, level, K, 2 d of the level's row, DP level flag
    input logic start_i,
    input logic [VID_W-1:0] start_vid_i,
    input logic [LVL_W-1:0] start_level_i,
    input logic [K_W-1:0] start_k_i,
    input logic [DMUL_W-1:0] start_d2_i,
    input logic start_dp_i,
    output logic can_start_o,
    output logic busy_o,
    output logic dp_o,  // the vector in the loop is at a DP level
    // Pairwise hand-over from the sorter
    input vtm_kb_ent_t [1:0] pair_i,
    input logic pair_two_i,
    input logic pair_last_i,
    output logic pair_take_o,
    // With SLOT_CP only (else not read): the pair's slots, the sorter's table, A's head payload
    // verilator lint_off UNUSEDSIGNAL
    input logic [1:0][NC_SLOT_W-1:0] pair_slot_i,
    input vtm_kb_pl_t [K_MAX+1:0] tab_i,
    input vtm_kb_pl_t hd_pl_i,
    // verilator lint_on UNUSEDSIGNAL
    // Announcements
    input logic adv_ok_i,
    output logic ann_valid_o,
    output vtm_lane_kb_t ann_o,
    // Discarded paths of the level, in key order, at the last announcement
    input logic dp_free_i,
    output logic dp_load_o,
    output vtm_kb_nc_ent_t [K_MAX-2:0] dp_ent_o,  // list entries 1 .. K_MAX-1 (key, slot)
    output vtm_path_sym_t [NSL-1:0] dp_tab_o,  // per slot: the symbols of its current child
    output logic [RANK_W-1:0] dp_cnt_o
);

  localparam int unsigned NIN = K_MAX + 2;  // merge inputs: list entries 1.., sibling, pair
  localparam int unsigned PW = $clog2(NIN + 1);
  localparam int unsigned CW = KCNT_W;
  localparam int unsigned SW = NC_SLOT_W;

  if ((K_MAX < 2) || (K_MAX > K_LIMIT)) begin : gen_k_check
    $error("vtm_kb_nc: K_MAX must be 2 .. K_LIMIT");
  end
  if (LAYER >= NT_MAX) begin : gen_layer_check
    $error("vtm_kb_nc: LAYER must be below NT_MAX");
  end
  if (PSYM_LO > 2 * LAYER + (IS_IM ? 2 : 1)) begin : gen_psym_check
    $error("vtm_kb_nc: PSYM_LO covers a symbol decided at this level");
  end
  if (NSL > (1 << SW)) begin : gen_slot_check
    $error("vtm_kb_nc: NC_SLOT_W too small for K_MAX");
  end

  // The symbols of an entry's current child: the parent's symbols plus this level's symbol.
  function automatic vtm_path_sym_t ent_sym(vtm_sym_t sym, vtm_path_sym_t path);
    vtm_path_sym_t p;
    p = path;
    if (IS_IM) begin
      p[LAYER].im = sym;
    end else begin
      p[LAYER].re = sym;
    end
    return p;
  endfunction

  // The sibling unit's result fills the first pending lookahead child of a search state.
  function automatic vtm_kb_srch_t srch_write(vtm_kb_srch_t e, logic wr, logic [PED_W-1:0] ped);
    vtm_kb_srch_t o;
    o = e;
    if (wr) begin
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

  // The list: entries 0 .. n_q-1 are valid and sorted; list_q[0] is the head, hd_q its payload
  // (equal to its table slot's).
  vtm_kb_nc_ent_t [ K_MAX-1:0] list_q;
  vtm_kb_nc_ent_t [ K_MAX-1:0] list_d;
  vtm_kb_pl_t     [   NSL-1:0] pl_q;
  vtm_kb_pl_t                  hd_q;
  vtm_kb_pl_t                  hd_d;
  logic           [    CW-1:0] n_q;
  logic           [    CW-1:0] n_d;
  logic                        run_q;
  logic                        ho_q;  // hand-over pairs still to come
  logic           [    SW-2:0] ho_pair_q;  // number q of the next pair (slots 2q, 2q+1)
  logic           [   K_W-1:0] ann_cnt_q;
  logic           [ VID_W-1:0] vid_q;
  logic           [ LVL_W-1:0] level_q;
  logic           [   K_W-1:0] k_q;
  logic           [DMUL_W-1:0] d2_q;
  logic                        dp_q;

  vtm_kb_nc_ent_t              head;
  logic                        head_valid;
  vtm_kb_nc_ent_t              repl;  // head's next sibling: key and slot
  vtm_kb_srch_t                repl_srch;  // its search state, the sibling write applied
  logic                        repl_ok;
  logic                        repl_valid;
  logic                        ann;
  logic                        last;
  logic                        take;
  logic           [    SW-2:0] take_pair;  // pair number of this cycle's take
  logic                        sib_start;
  logic                        wr_valid;
  logic           [    SW-1:0] wr_slot;
  logic           [ PED_W-1:0] wr_ped;
  logic                        wr_head;  // the sibling write is for the head's parent

  assign head       = list_q[0];
  assign head_valid = (n_q != '0);
  assign repl_ok    = (hd_q.srch.la[0].st == LA_KNOWN);
  assign wr_head    = wr_valid & (wr_slot == head.slot);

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

  // nx (the child after the carried ones) is on the side not preferred next: its u for the
  // sibling unit comes from the frontier.
  logic           nx_aw;
  logic [U_W-1:0] nx_u;

  assign nx_aw       = ~hd_q.srch.se.side_aw;
  assign nx_u        = kb_mags_u(nx_aw ? hd_q.srch.se.mag_aw : hd_q.srch.se.mag_tw);
  assign take        = start_i | (ann & ho_q);
  assign take_pair   = start_i ? '0 : ho_pair_q;
  assign pair_take_o = take;
  assign sib_start   = ann & ~last & hd_q.srch.nx_valid;
  assign repl_valid  = repl_ok & ~last;

  vtm_kb_sib u_sib (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (sib_start),
      .start_slot_i   (head.slot),
      .start_ped_par_i(hd_q.ped_par),
      .start_u_i      (nx_u),
      .wr_valid_o     (wr_valid),
      .wr_slot_o      (wr_slot),
      .wr_ped_o       (wr_ped)
  );

  // ---------------------------------------------------------------------------------------------
  // The head's next sibling: its carried child moves up, the child after them (nx) becomes
  // pending (started in vtm_kb_sib this cycle) and the frontier moves one SE step. The frontier
  // holds nx itself on nx's side (the side not preferred next, ~side_aw) and the next symbol on
  // the other, so nx's symbol and u are read from it, and the step advances nx's side; the side
  // of the new nx is picked on the advanced frontier. Its key is the head's la[0] key, from the
  // head register.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    vtm_kb_srch_t       h;
    vtm_kb_srch_t       r;
    logic         [1:0] pick;
    vtm_sym_t           two;
    h   = hd_q.srch;
    two = vtm_sym_t'(2);
    r   = h;
    if (nx_aw) begin
      r.se.sym_aw  = h.se.tw_up ? (h.se.sym_aw - two) : (h.se.sym_aw + two);
      r.se.mag_aw  = kb_mags_step(h.se.mag_aw, d2_q);
      r.se.left_aw = h.se.left_aw - LEFT_W'(1'b1);
    end else begin
      r.se.sym_tw  = h.se.tw_up ? (h.se.sym_tw + two) : (h.se.sym_tw - two);
      r.se.mag_tw  = kb_mags_step(h.se.mag_tw, d2_q);
      r.se.left_tw = h.se.left_tw - LEFT_W'(1'b1);
    end
    pick          = kb_se_pick(h.se.side_aw, r.se.left_tw, r.se.left_aw);
    r.sym         = h.la[0].sym;
    r.la[0]       = h.la[1];
    r.la[1].st    = h.nx_valid ? LA_PEND : LA_NONE;
    r.la[1].ped   = '0;
    r.la[1].sym   = nx_aw ? h.se.sym_aw : h.se.sym_tw;
    r.nx_valid    = h.nx_valid & pick[1];
    r.se.side_aw  = ~pick[0];
    repl_srch     = srch_write(r, wr_head, wr_ped);
    repl.key.ped  = h.la[0].ped;
    repl.key.rank = head.key.rank;
    repl.slot     = head.slot;
  end

  // ---------------------------------------------------------------------------------------------
  // Merge of keys: list entries 1 .. K_MAX-1, the sibling and the pair, each placed at the
  // number of valid inputs with a smaller key (all keys differ). Entry i can only move to
  // i-1 .. i+2.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned XR = K_MAX - 1;  // merge input of the sibling
  localparam int unsigned XP0 = K_MAX;  // merge inputs of the pair
  localparam int unsigned XP1 = K_MAX + 1;

  vtm_kb_nc_ent_t [  NIN-1:0]         mrg_in;
  logic           [  NIN-1:0]         mrg_v;
  logic           [  NIN-1:0][PW-1:0] mrg_pos;
  vtm_kb_nc_ent_t [K_MAX-1:0]         merged;
  logic           [   CW-1:0]         n_merged;
  logic           [  NIN-1:0]         lt_r;  // input x is before the sibling
  logic           [  NIN-1:0]         lt_p0;  // input x is before pair entry 0
  logic           [  NIN-1:0]         lt_p1;  // input x is before pair entry 1

  always_comb begin
    for (int unsigned i = 0; i < K_MAX - 1; i++) begin
      mrg_in[i] = list_q[i+1];
      mrg_v[i]  = CW'(i + 1) < n_q;
    end
    mrg_in[XR]       = repl;
    mrg_v[XR]        = repl_valid;
    mrg_in[XP0].key  = kb_ent_key(pair_i[0]);
    mrg_in[XP0].slot = SLOT_CP ? pair_slot_i[0] : {take_pair, 1'b0};
    mrg_v[XP0]       = ho_q;
    mrg_in[XP1].key  = kb_ent_key(pair_i[1]);
    mrg_in[XP1].slot = SLOT_CP ? pair_slot_i[1] : {take_pair, 1'b1};
    mrg_v[XP1]       = ho_q & pair_two_i;
  end

  // Positions: the list part is sorted and pair entry 0 is before entry 1, so only the
  // comparisons with the three new inputs are needed (an invalid input is after every valid one).
  always_comb begin
    for (int unsigned x = 0; x < NIN; x++) begin
      lt_r[x]  = kb_key_lt(mrg_v[x], mrg_in[x].key, mrg_v[XR], mrg_in[XR].key);
      lt_p0[x] = kb_key_lt(mrg_v[x], mrg_in[x].key, mrg_v[XP0], mrg_in[XP0].key);
      lt_p1[x] = kb_key_lt(mrg_v[x], mrg_in[x].key, mrg_v[XP1], mrg_in[XP1].key);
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
  // Head register: after an announcement the new head is list entry 1 or the sibling. Entries
  // further down have entry 1 ahead, pair entry 1 has pair entry 0 ahead, and pair entry 0 (pair
  // q, loaded in announcement q-1, q >= 1) has a first child of pairs 0 .. q-1 ahead: those are
  // 2q entries, at most q of them announced by the end of this cycle, and every one has a
  // smaller key than pair q's (the hand-over is in key order). So the head register loads list
  // entry 1's table slot, read from flops in parallel with the compares, or the sibling's new
  // search state; only the choice, one compare, waits.
  // ---------------------------------------------------------------------------------------------
  vtm_kb_pl_t rd1;  // payload of list entry 1, the sibling write applied
  vtm_kb_pl_t repl_pl;
  logic       hd_l1;  // list entry 1 is the new head

  always_comb begin
    rd1          = pl_q[list_q[1].slot];
    rd1.srch     = srch_write(rd1.srch, wr_valid & (wr_slot == list_q[1].slot), wr_ped);
    repl_pl      = hd_q;
    repl_pl.srch = repl_srch;
    hd_l1        = mrg_v[0] & lt_r[0];
  end

  always_comb begin
    if (start_i) begin
      hd_d = kb_pl_mask(SLOT_CP ? hd_pl_i : kb_ent_pl(pair_i[0]), PSYM_LO);
    end else if (ann) begin
      hd_d = hd_l1 ? rd1 : repl_pl;
    end else begin
      hd_d      = hd_q;
      hd_d.srch = srch_write(hd_q.srch, wr_head, wr_ped);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Payload table: a pair's entries into slots 2q and 2q+1, the sibling's new search state into
  // the head's slot, the sibling unit's PED into the slot it names (that entry's la[1]: its
  // la[0] was known when it was started). One source per slot and cycle, the pair first: at a
  // start a late write of the previous vector may name slot 0 or 1.
  // ---------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NSL; s++) begin : gen_slot
    localparam int unsigned SU = s;
    logic       wr_pair;
    logic       wr_repl;
    logic       wr_sib;
    vtm_kb_pl_t pl_d;

    if (SLOT_CP) begin : gen_cp
      assign wr_pair = take & ((pair_slot_i[0] == SW'(SU))
                     | (pair_two_i & (pair_slot_i[1] == SW'(SU))));
    end else if ((SU % 2) == 0) begin : gen_even
      assign wr_pair = take & (take_pair == (SW - 1)'(SU / 2));
    end else begin : gen_odd
      assign wr_pair = take & pair_two_i & (take_pair == (SW - 1)'(SU / 2));
    end
    assign wr_repl = ann & repl_valid & (head.slot == SW'(SU));
    assign wr_sib  = wr_valid & (wr_slot == SW'(SU));

    // The parent's PED and symbols come only with the pair; the search state also from the
    // sibling; la[1]'s PED and state also from the sibling unit.
    always_comb begin
      pl_d = pl_q[s];
      if (wr_pair) begin
        pl_d = kb_pl_mask(SLOT_CP ? tab_i[SU] : kb_ent_pl(pair_i[SU%2]), PSYM_LO);
      end else if (wr_repl) begin
        pl_d.srch = repl_srch;
      end else begin
        pl_d.srch.la[1].st  = LA_KNOWN;
        pl_d.srch.la[1].ped = wr_ped;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_pair) begin
        pl_q[s].ped_par <= pl_d.ped_par;
        pl_q[s].path    <= pl_d.path;
      end
      if (wr_pair || wr_repl) begin
        pl_q[s].srch.sym       <= pl_d.srch.sym;
        pl_q[s].srch.la[0]     <= pl_d.srch.la[0];
        pl_q[s].srch.la[1].sym <= pl_d.srch.la[1].sym;
        pl_q[s].srch.nx_valid  <= pl_d.srch.nx_valid;
        pl_q[s].srch.se        <= pl_d.srch.se;
      end
      if (wr_pair || wr_repl || wr_sib) begin
        pl_q[s].srch.la[1].st  <= pl_d.srch.la[1].st;
        pl_q[s].srch.la[1].ped <= pl_d.srch.la[1].ped;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next list: pair 0 at a start, the merge after an announcement, else the held list.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    if (start_i) begin
      list_d    = list_q;
      list_d[0] = mrg_in[XP0];
      list_d[1] = mrg_in[XP1];
      n_d       = pair_two_i ? CW'(2'd2) : CW'(1'b1);
    end else if (ann) begin
      list_d = merged;
      n_d    = n_merged;
    end else begin
      list_d = list_q;
      n_d    = n_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      ho_q      <= 1'b0;
      ho_pair_q <= '0;
      ann_cnt_q <= '0;
      n_q       <= '0;
    end else begin
      n_q <= n_d;
      if (take) begin
        ho_pair_q <= take_pair + (SW - 1)'(1'b1);
      end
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
    if (start_i || ann) begin
      list_q <= list_d;
    end
    if (start_i || ann || wr_valid) begin
      hd_q <= hd_d;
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
  // Outputs. At the last announcement no sibling is inserted and every pair is in, so the merge
  // is list entries 1 .. n_q-1 in place: DP_l is those entries (keys and slots) with the
  // symbols of every slot, which the DP store copies slot by slot (no read by slot here).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned j = 0; j < K_MAX - 1; j++) begin
      dp_ent_o[j] = list_q[j+1];
    end
    for (int unsigned s = 0; s < NSL; s++) begin
      dp_tab_o[s] = ent_sym(pl_q[s].srch.sym, pl_q[s].path);
    end
    dp_cnt_o       = RANK_W'(n_merged);
    ann_o.vid      = vid_q;
    ann_o.level    = level_q;
    ann_o.rank     = RANK_W'(ann_cnt_q);
    ann_o.last     = last;
    ann_o.dp_cnt   = last ? RANK_W'(n_merged) : '0;
    ann_o.path.ped = head.key.ped;
    ann_o.path.sym = ent_sym(hd_q.srch.sym, hd_q.path);
  end

  assign ann_valid_o = ann;
  assign dp_load_o   = ann & last & dp_q;
  assign can_start_o = ~run_q | (ann & last);
  assign busy_o      = run_q;
  assign dp_o        = dp_q;

endmodule
