// vtm_tile_disp: tile dispatcher of the job manager.
// Function: a weighted round-robin arbiter (vtm_wrr_arb, weight = tiles per turn) picks one
//   ring's offered tile when the issue register is free, an engine has a slot credit
//   (vtm_credit_cnt, TB_SLOTS per engine, returned by the tile buffer's slot-free pulse) and the
//   tile-order FIFO has room. The engine is chosen round-robin among engines with a credit
//   (vtm_rr_arb), its next slot alternates, and its index is queued in the tile-order FIFO for
//   the distributor. The issue register then sends the tile command to the engine's tile
//   buffer and, after it was taken, the fetch commands: H (elem 0, NR * NT * 4 bytes, TILE_H
//   only), then the y vectors as one run (Y_STRIDE == NR * 4: elem TB_Y_OFFSET, n * NR * 4
//   bytes) or one fetch per vector (elem TB_Y_OFFSET + j * NR, address stepped by Y_STRIDE).
// Latency: tile taken to tile command one cycle; one fetch command per cycle after it; a new
//   tile is taken in the cycle after the last command of the previous one (at most 7 cycles
//   per tile, against one tile per 20 cycles needed by two QR engines).
// Handshakes: tile offers are taken by tile_take_o; tile and fetch commands and the order FIFO
//   output are valid/ready; slot-free pulses return credits.
// Reset: control state, credits and slot pointers reset; command registers have enables.
module vtm_tile_disp
  import vtm_pkg::*;
  import vtm_jm_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = 8,
    parameter int unsigned NUM_QR      = 2,
    parameter int unsigned ORDER_DEPTH = 16
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Tiles offered by the rings' tile generators (request: the ring has tiles left)
    input  logic           [NUM_RINGS-1:0]               tile_req_i,
    input  logic           [NUM_RINGS-1:0]               tile_valid_i,
    input  vtm_jm_tile_t   [NUM_RINGS-1:0]               tile_i,
    input  logic           [NUM_RINGS-1:0][WEIGHT_W-1:0] weight_i,
    output logic           [NUM_RINGS-1:0]               tile_take_o,
    // Tile commands to the tile buffers (one valid per engine, shared command)
    output logic           [   NUM_QR-1:0]               tb_cmd_valid_o,
    input  logic           [   NUM_QR-1:0]               tb_cmd_ready_i,
    output vtm_tile_cmd_t                                tb_cmd_o,
    input  logic           [   NUM_QR-1:0]               tb_slot_free_i,
    // Tile fetch commands toward the fetch port
    output logic                                         fetch_valid_o,
    input  logic                                         fetch_ready_i,
    output vtm_fetch_cmd_t                               fetch_cmd_o,
    // Tile-order FIFO output to the distributor
    output logic                                         order_valid_o,
    input  logic                                         order_ready_i,
    output logic           [ QR_IDX_W-1:0]               order_engine_o
);

  localparam int RingIdxW = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;
  localparam int EngIdxW = (NUM_QR > 1) ? $clog2(NUM_QR) : 1;
  localparam int CreditW = $clog2(TB_SLOTS + 1);
  localparam int OrderCntW = $clog2(ORDER_DEPTH + 1);
  localparam logic [YT_W-1:0] YFetchOne = 1;

  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_rings_check
    $error("vtm_tile_disp: NUM_RINGS must be 1..RINGS_LIMIT");
  end
  if (NUM_QR < 1 || NUM_QR > QR_LIMIT) begin : gen_qr_check
    $error("vtm_tile_disp: NUM_QR must be 1..QR_LIMIT");
  end
  if (ORDER_DEPTH < 2) begin : gen_order_check
    $error("vtm_tile_disp: ORDER_DEPTH must be at least 2");
  end

  // Arbitration.
  logic         [NUM_RINGS-1:0]              ring_req;
  logic         [NUM_RINGS-1:0]              ring_grant;
  logic         [ RingIdxW-1:0]              ring_idx;
  logic         [   NUM_QR-1:0]              eng_avail;
  logic         [   NUM_QR-1:0]              eng_grant;
  logic         [  EngIdxW-1:0]              eng_idx;
  // Credit and FIFO levels are observed by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  (* unused *)
  logic         [   NUM_QR-1:0][CreditW-1:0] eng_count;
  (* unused *)
  logic         [OrderCntW-1:0]              order_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                      order_ready;
  logic         [ QR_IDX_W-1:0]              order_in;
  logic                                      can_take;
  logic                                      take;
  logic         [   NUM_QR-1:0]              slot_next_q;
  logic                                      slot_sel;
  // Issue register.
  logic                                      busy_q;
  logic                                      busy_d;
  logic                                      tb_pend_q;
  logic                                      tb_pend_d;
  logic                                      h_pend_q;
  logic                                      h_pend_d;
  logic         [     YT_W-1:0]              y_left_q;
  logic         [     YT_W-1:0]              y_left_d;
  // The tile's first y address is taken into the y address accumulator instead.
  // verilator lint_off UNUSEDSIGNAL
  vtm_jm_tile_t                              tile_q;
  // verilator lint_on UNUSEDSIGNAL
  logic         [  EngIdxW-1:0]              eng_q;
  logic                                      slot_q;
  logic         [   AXI_AW-1:0]              y_cur_q;
  logic         [TB_ELEM_W-1:0]              y_elem_q;
  logic                                      tb_take;
  logic                                      fetch_take;

  // ---------------------------------------------------------------------------------------------
  // Ring and engine choice. The arbiter sees every ring with tiles left, so that a ring keeps its
  // weighted turn while its generator computes the next tile; the granted ring's tile is taken
  // once it is offered.
  // ---------------------------------------------------------------------------------------------
  assign can_take = ~busy_q & (eng_avail != '0) & order_ready;
  assign ring_req = tile_req_i;
  assign take     = can_take & ((ring_grant & tile_valid_i) != '0);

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

  vtm_rr_arb #(
      .N(NUM_QR)
  ) u_eng_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (eng_avail),
      .grant_o    (eng_grant),
      .grant_idx_o(eng_idx),
      .advance_i  (take)
  );

  for (genvar e = 0; e < NUM_QR; e++) begin : gen_credit
    vtm_credit_cnt #(
        .MAX (TB_SLOTS),
        .INIT(TB_SLOTS)
    ) u_slot_credit (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .take_i (take & eng_grant[e]),
        .give_i (tb_slot_free_i[e]),
        .avail_o(eng_avail[e]),
        .count_o(eng_count[e])
    );
  end

  // Each engine's tile buffer fills its slots alternately, in command order.
  always_comb begin
    slot_sel = slot_next_q[0];
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      if (eng_idx == EngIdxW'(e)) begin
        slot_sel = slot_next_q[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_next_q <= '0;
    end else if (take) begin
      slot_next_q <= slot_next_q ^ eng_grant;
    end
  end

  always_comb begin
    order_in              = '0;
    order_in[EngIdxW-1:0] = eng_idx;
  end

  vtm_fifo #(
      .WIDTH(QR_IDX_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid_o),
      .out_ready_i(order_ready_i),
      .out_data_o (order_engine_o),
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
      h_pend_d  = (tile_i[ring_idx].hdr.kind == TILE_H);
      y_left_d  = tile_i[ring_idx].y_run ? YFetchOne : tile_i[ring_idx].hdr.nvec;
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
      tile_q   <= tile_i[ring_idx];
      eng_q    <= eng_idx;
      slot_q   <= slot_sel;
      y_cur_q  <= tile_i[ring_idx].y_addr;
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
    tb_cmd_o.slot  = TB_SLOT_W'(slot_q);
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
    fetch_cmd_o.slot                = TB_SLOT_W'(slot_q);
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
