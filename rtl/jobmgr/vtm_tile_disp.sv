// vtm_tile_disp: tile dispatcher of the job manager.
// Function: a weighted round-robin arbiter (vtm_wrr_arb, weight = tiles per turn) picks one
//   ring's offered tile when the issue register is free and the tile-order FIFO has room, among
//   rings whose tile can go now: a TILE_H tile needs an engine with a free slot (and, if it opens
//   a group, a free record entry of that engine), a TILE_Y tile a free slot of its group's
//   engine. A ring whose tile waits only for a slot (a TILE_Y tile, a tile that opens a group
//   while an engine has a free entry) keeps requesting, so it keeps its turn; one whose tile
//   waits for a record entry, or is throttled (tile_bw_ok_i low), leaves it while another
//   ring's tile can go; while its tokens are checked (tile_bw_wait_i) it keeps it. A TILE_H
//   tile's engine is round robin among the eligible ones (vtm_rr_arb); its group's TILE_Y tiles
//   go to the same engine. The slot is the engine's lowest free one (free bit vector, set again
//   by the tile buffer's free report with the slot index); the record entry comes from
//   vtm_jm_rec_alloc. The tile's engine and kind are queued in the tile-order FIFO. The issue
//   register then sends the tile command and the fetch commands: H (elem 0, NR * NT * 4 bytes,
//   TILE_H only), then the y vectors as one run (Y_STRIDE == NR * 4) or one fetch per vector.
// Latency: tile taken to tile command one cycle, then one fetch command per cycle; the next
//   tile is taken in the cycle after the previous one's last command (3 to 7 cycles a tile).
// Handshakes: tile offers are taken by tile_take_o; tile and fetch commands and the order FIFO
//   output are valid/ready; slot-free, record-free and context-free are pulses.
// Reset: control state, free vectors and slot state reset; command registers have enables.
module vtm_tile_disp
  import vtm_pkg::*;
  import vtm_jm_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = 8,
    parameter int unsigned NUM_QR      = 2,
    parameter int unsigned SLOTS       = 2,
    parameter int unsigned REC_DEPTH   = 8,
    parameter int unsigned ORDER_DEPTH = 16
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Tiles offered by the rings' tile generators (request: the ring has tiles left)
    input  logic            [NUM_RINGS-1:0]                tile_req_i,
    input  logic            [NUM_RINGS-1:0]                tile_valid_i,
    input  vtm_jm_tile_t    [NUM_RINGS-1:0]                tile_i,
    input  logic            [NUM_RINGS-1:0][ WEIGHT_W-1:0] weight_i,
    output logic            [NUM_RINGS-1:0]                tile_take_o,
    // Bandwidth regulation per ring: the offered tile has its tokens (1 when regulation is off),
    // or its tokens are still being checked
    input  logic            [NUM_RINGS-1:0]                tile_bw_ok_i,
    input  logic            [NUM_RINGS-1:0]                tile_bw_wait_i,
    // Tile commands to the tile buffers (one valid per engine, shared command)
    output logic            [   NUM_QR-1:0]                tb_cmd_valid_o,
    input  logic            [   NUM_QR-1:0]                tb_cmd_ready_i,
    output vtm_tile_cmd_t                                  tb_cmd_o,
    input  logic            [   NUM_QR-1:0]                tb_slot_free_i,
    input  logic            [   NUM_QR-1:0][TB_SLOT_W-1:0] tb_slot_free_slot_i,
    // Record entries: the distributor's report, and job contexts freed by their rings
    input  logic                                           rec_free_valid_i,
    input  vtm_rec_free_t                                  rec_free_i,
    input  logic            [CTX_LIMIT-1:0]                ctx_free_i,
    // Tile fetch commands toward the fetch port
    output logic                                           fetch_valid_o,
    input  logic                                           fetch_ready_i,
    output vtm_fetch_cmd_t                                 fetch_cmd_o,
    // Tile-order FIFO output to the distributor
    output logic                                           order_valid_o,
    input  logic                                           order_ready_i,
    output vtm_dist_order_t                                order_o
);

  localparam int RingIdxW = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;
  localparam int EngIdxW = (NUM_QR > 1) ? $clog2(NUM_QR) : 1;
  localparam logic [SLOTS-1:0] SlotOne = 1;
  localparam int OrderCntW = $clog2(ORDER_DEPTH + 1);
  localparam logic [YT_W-1:0] YFetchOne = 1;

  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_rings_check
    $error("vtm_tile_disp: NUM_RINGS must be 1..RINGS_LIMIT");
  end
  if (NUM_QR < 1 || NUM_QR > QR_LIMIT) begin : gen_qr_check
    $error("vtm_tile_disp: NUM_QR must be 1..QR_LIMIT");
  end
  if ((SLOTS < 2) || (SLOTS > TB_SLOTS_MAX)) begin : gen_slots_check
    $error("vtm_tile_disp: SLOTS must be 2..TB_SLOTS_MAX");
  end
  if (ORDER_DEPTH < 2) begin : gen_order_check
    $error("vtm_tile_disp: ORDER_DEPTH must be at least 2");
  end

  // Arbitration.
  logic            [NUM_RINGS-1:0]                ring_req;
  logic            [NUM_RINGS-1:0]                ring_ok;
  logic            [NUM_RINGS-1:0]                ring_hold;
  logic            [NUM_RINGS-1:0]                ring_slot_wait;
  logic            [NUM_RINGS-1:0]                ring_go;
  logic            [NUM_RINGS-1:0]                ring_grant;
  logic            [ RingIdxW-1:0]                ring_idx;
  vtm_jm_tile_t                                   tile_sel;
  logic                                           sel_opens;
  logic                                           sel_closes;
  logic            [   NUM_QR-1:0]                eng_elig;
  // The engine arbiter's index is used; its one-hot grant is not.
  // verilator lint_off UNUSEDSIGNAL
  logic            [   NUM_QR-1:0]                eng_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic            [  EngIdxW-1:0]                eng_rr_idx;
  logic            [  EngIdxW-1:0]                eng_idx;
  // Slots: free bit vector per engine, lowest free index.
  logic            [   NUM_QR-1:0][    SLOTS-1:0] slot_free_q;
  logic            [   NUM_QR-1:0][    SLOTS-1:0] slot_free_d;
  logic            [   NUM_QR-1:0][    SLOTS-1:0] slot_pick;
  logic            [   NUM_QR-1:0][TB_SLOT_W-1:0] slot_pick_idx;
  logic            [   NUM_QR-1:0]                slot_avail;
  logic            [TB_SLOT_W-1:0]                slot_sel;
  // Record entries and open groups.
  logic            [   NUM_QR-1:0]                rec_avail;
  logic            [   NUM_QR-1:0][    REC_W-1:0] rec_idx;
  logic            [   NUM_QR-1:0]                rec_gen;
  logic            [  EngIdxW-1:0]                sel_grp_eng;
  logic            [    REC_W-1:0]                sel_grp_rec;
  logic                                           sel_grp_gen;
  logic            [    REC_W-1:0]                sel_rec;
  logic                                           sel_gen;
  // Open flags are observed by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic            [CTX_LIMIT-1:0]                grp_open;
  // verilator lint_on UNUSEDSIGNAL
  logic            [CTX_LIMIT-1:0][  EngIdxW-1:0] grp_eng;
  logic            [CTX_LIMIT-1:0][    REC_W-1:0] grp_rec;
  logic            [CTX_LIMIT-1:0]                grp_gen;
  // The FIFO level is observed by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  (* unused *)
  logic            [OrderCntW-1:0]                order_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           order_ready;
  vtm_dist_order_t                                order_in;
  logic                                           can_take;
  logic                                           take;
  // Issue register.
  logic                                           busy_q;
  logic                                           busy_d;
  logic                                           tb_pend_q;
  logic                                           tb_pend_d;
  logic                                           h_pend_q;
  logic                                           h_pend_d;
  logic            [     YT_W-1:0]                y_left_q;
  logic            [     YT_W-1:0]                y_left_d;
  // The tile's first y address is taken into the y address accumulator instead.
  // verilator lint_off UNUSEDSIGNAL
  vtm_jm_tile_t                                   tile_q;
  // verilator lint_on UNUSEDSIGNAL
  logic            [  EngIdxW-1:0]                eng_q;
  logic            [TB_SLOT_W-1:0]                slot_q;
  logic            [   AXI_AW-1:0]                y_cur_q;
  logic            [TB_ELEM_W-1:0]                y_elem_q;
  logic                                           tb_take;
  logic                                           fetch_take;

  // ---------------------------------------------------------------------------------------------
  // Which rings' tiles can go. A ring with tiles left requests while its generator computes the
  // next tile (it keeps its weighted turn); an offered tile that waits for a record entry drops
  // the request while another ring's tile can go, so the other rings' tiles (among them the
  // TILE_Y tiles that free entries) flow. A ring that dropped out is served with its full
  // weight at its next turn.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      if (tile_i[r].hdr.kind == TILE_Y) begin
        ring_ok[r] = slot_avail[grp_eng[tile_i[r].hdr.ctx]];
      end else if (tile_i[r].hdr.group_last) begin
        ring_ok[r] = (slot_avail != '0);
      end else begin
        ring_ok[r] = ((slot_avail & rec_avail) != '0);
      end
    end
  end

  // A ring whose offered tile waits for a record entry gives up its turn while another ring's
  // tile can go (so a group's TILE_Y tiles, which free entries, pass it). A tile that waits only
  // for a slot (a TILE_Y tile for its group's engine, a group's opening tile while an engine
  // has a free entry, a single-tile group while every slot is in use) keeps requesting: the
  // dispatched tiles drain and free slots without any further dispatch, so holding the turn
  // cannot deadlock, and a ring that dropped out whenever its engine had no free slot could
  // lose every turn to rings whose tiles take any engine. When no offered tile can go, every
  // ring keeps requesting and the holder keeps its turn, so the shares follow the weights when
  // the tile buffers are the bottleneck. A throttled ring (tile_bw_ok_i low, tokens checked) is
  // one whose tile cannot go: the other rings take its turns. With regulation off tile_bw_ok_i
  // is 1 and tile_bw_wait_i 0: the rule is unchanged.
  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      ring_slot_wait[r] = (tile_i[r].hdr.kind == TILE_Y) | tile_i[r].hdr.group_last |
          (rec_avail != '0);
    end
  end

  assign ring_hold = (~ring_ok & ~ring_slot_wait) | (~tile_bw_ok_i & ~tile_bw_wait_i);
  assign ring_go   = tile_req_i & tile_valid_i & ring_ok & tile_bw_ok_i;
  assign can_take  = ~busy_q & order_ready;
  assign ring_req  = tile_req_i & ~(tile_valid_i & ring_hold &{NUM_RINGS{ring_go != '0}});
  assign take      = can_take & ((ring_grant & ring_go) != '0);

  vtm_wrr_arb #(
      .N       (NUM_RINGS),
      .WEIGHT_W(WEIGHT_W)
  ) u_ring_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ring_req),
      .weight_i   (weight_i),
      .grant_o    (ring_grant),
      .grant_idx_o(ring_idx),
      .advance_i  (take)
  );

  // The granted ring's tile and its group.
  always_comb begin
    tile_sel    = tile_i[ring_idx];
    sel_opens   = (tile_sel.hdr.kind == TILE_H) & ~tile_sel.hdr.group_last;
    sel_closes  = tile_sel.hdr.group_last;
    sel_grp_eng = grp_eng[tile_sel.hdr.ctx];
    sel_grp_rec = grp_rec[tile_sel.hdr.ctx];
    sel_grp_gen = grp_gen[tile_sel.hdr.ctx];
    eng_elig    = sel_opens ? (slot_avail & rec_avail) : slot_avail;
  end

  // Engine of a TILE_H tile: round robin among the eligible engines, advanced per group.
  vtm_rr_arb #(
      .N(NUM_QR)
  ) u_eng_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eng_elig),
      .grant_o    (eng_grant),
      .grant_idx_o(eng_rr_idx),
      .advance_i  (take & (tile_sel.hdr.kind == TILE_H))
  );

  assign eng_idx = (tile_sel.hdr.kind == TILE_Y) ? sel_grp_eng : eng_rr_idx;

  vtm_jm_rec_alloc #(
      .NUM_QR   (NUM_QR),
      .REC_DEPTH(REC_DEPTH)
  ) u_rec_alloc (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .rec_avail_o             (rec_avail),
      .rec_idx_o               (rec_idx),
      .rec_gen_o               (rec_gen),
      .disp_open_i             (take & sel_opens),
      .disp_close_i            (take & sel_closes),
      .disp_ctx_i              (tile_sel.hdr.ctx),
      .disp_eng_i              (eng_idx),
      .grp_open_o              (grp_open),
      .grp_eng_o               (grp_eng),
      .grp_rec_o               (grp_rec),
      .grp_gen_o               (grp_gen),
      .dist_jm_rec_free_valid_i(rec_free_valid_i),
      .dist_jm_rec_free_i      (rec_free_i),
      .ctx_free_i              (ctx_free_i)
  );

  // Slots: lowest free slot per engine; taken with the tile, free again with the tile buffer's
  // report (a slot is reported only after it was taken, so the two never meet in one bit).
  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      slot_pick[e]     = slot_free_q[e] & (~slot_free_q[e] + SlotOne);
      slot_avail[e]    = (slot_free_q[e] != '0);
      slot_pick_idx[e] = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (slot_pick[e][s]) begin
          slot_pick_idx[e] = slot_pick_idx[e] | TB_SLOT_W'(s);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      slot_free_d[e] = slot_free_q[e];
      if (tb_slot_free_i[e]) begin
        slot_free_d[e] = slot_free_d[e] | (SlotOne << tb_slot_free_slot_i[e]);
      end
      if (take && (32'(eng_idx) == e)) begin
        slot_free_d[e] = slot_free_d[e] & ~slot_pick[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
    end else begin
      slot_free_q <= slot_free_d;
    end
  end

  // Slot and record entry of the taken tile.
  assign slot_sel = slot_pick_idx[eng_idx];
  assign sel_rec  = rec_idx[eng_idx];
  assign sel_gen  = rec_gen[eng_idx];

  always_comb begin
    order_in                     = '0;
    order_in.engine[EngIdxW-1:0] = eng_idx;
    order_in.kind                = tile_sel.hdr.kind;
  end

  vtm_fifo #(
      .WIDTH($bits(vtm_dist_order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid_o),
      .out_ready_i(order_ready_i),
      .out_data_o (order_o),
      .count_o    (order_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Issue register: tile command first, then the fetch commands one per cycle.
  // ---------------------------------------------------------------------------------------------
  assign tb_take    = tb_pend_q & tb_cmd_ready_i[eng_q];
  assign fetch_take = fetch_valid_o & fetch_ready_i;

  always_comb begin
    busy_d    = busy_q;
    tb_pend_d = tb_pend_q & ~tb_take;
    h_pend_d  = h_pend_q;
    y_left_d  = y_left_q;
    if (fetch_take) begin
      if (h_pend_q) begin
        h_pend_d = 1'b0;
      end else begin
        y_left_d = y_left_q - YFetchOne;
      end
    end
    if (busy_q && !tb_pend_d && !h_pend_d && (y_left_d == '0)) begin
      busy_d = 1'b0;
    end
    if (take) begin
      busy_d    = 1'b1;
      tb_pend_d = 1'b1;
      h_pend_d  = (tile_sel.hdr.kind == TILE_H);
      y_left_d  = tile_sel.y_run ? YFetchOne : tile_sel.hdr.nvec;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      tb_pend_q <= 1'b0;
      h_pend_q  <= 1'b0;
      y_left_q  <= '0;
    end else begin
      busy_q    <= busy_d;
      tb_pend_q <= tb_pend_d;
      h_pend_q  <= h_pend_d;
      y_left_q  <= y_left_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      tile_q <= tile_sel;
      // The group's record entry: allocated now (TILE_H opening a group), the group's (TILE_Y),
      // none (single-tile group).
      if (sel_opens) begin
        tile_q.hdr.rec     <= sel_rec;
        tile_q.hdr.rec_gen <= sel_gen;
      end else if (tile_sel.hdr.kind == TILE_Y) begin
        tile_q.hdr.rec     <= sel_grp_rec;
        tile_q.hdr.rec_gen <= sel_grp_gen;
      end else begin
        tile_q.hdr.rec     <= '0;
        tile_q.hdr.rec_gen <= 1'b0;
      end
      eng_q    <= eng_idx;
      slot_q   <= slot_sel;
      y_cur_q  <= tile_sel.y_addr;
      y_elem_q <= TB_ELEM_W'(TB_Y_OFFSET);
    end else if (fetch_take && !h_pend_q) begin
      y_cur_q  <= y_cur_q + AXI_AW'(tile_q.y_stride);
      y_elem_q <= y_elem_q + TB_ELEM_W'(tile_q.hdr.params.nr);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Commands.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    tb_cmd_o       = '0;
    tb_cmd_o.hdr   = tile_q.hdr;
    tb_cmd_o.slot  = slot_q;
    tb_cmd_o.elems = tile_q.elems;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      tb_cmd_valid_o[e] = tb_pend_q && (eng_q == EngIdxW'(e));
    end
  end

  // Fetches leave only after the tile command: the tile buffer knows the slot before any beat.
  always_comb begin
    fetch_valid_o                   = busy_q & ~tb_pend_q & (h_pend_q | (y_left_q != '0));
    fetch_cmd_o                     = '0;
    fetch_cmd_o.dest                = FETCH_TILE;
    fetch_cmd_o.ctx                 = tile_q.hdr.ctx;
    fetch_cmd_o.ring                = tile_q.hdr.ring;
    fetch_cmd_o.engine[EngIdxW-1:0] = eng_q;
    fetch_cmd_o.slot                = slot_q;
    if (h_pend_q) begin
      fetch_cmd_o.addr   = tile_q.h_addr;
      fetch_cmd_o.nbytes = FETCH_LEN_W'({tile_q.h_elems, 2'b00});
      fetch_cmd_o.elem   = '0;
    end else begin
      fetch_cmd_o.addr = y_cur_q;
      fetch_cmd_o.nbytes = tile_q.y_run ? FETCH_LEN_W'({tile_q.y_elems, 2'b00}) :
          FETCH_LEN_W'({tile_q.hdr.params.nr, 2'b00});
      fetch_cmd_o.elem = y_elem_q;
    end
  end

  assign tile_take_o = take ? ring_grant : '0;

endmodule
