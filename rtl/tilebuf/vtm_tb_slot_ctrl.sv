// vtm_tb_slot_ctrl: tile commands and per-slot state of the tile buffer.
// Function: accepts a tile command when its slot is free, keeps the command (header, element
//   count) per slot, counts the elements the beats have written into each slot (beats may come
//   before, with or after the command), ORs the beats' error flags per slot, and queues the slots
//   in command order per kind: TILE_H slots for the QR schedule, TILE_Y slots for the replay
//   read, each queue popped when its path starts the tile. A TILE_Y tile starts only after every
//   older TILE_H tile has started (per Y slot, the set of older H slots not yet started), so it
//   may start while such a tile streams; a TILE_H tile may start while older TILE_Y tiles wait
//   at the replay for their record. A slot is complete when its command is held and its fill
//   count equals the command's element count; it is released when the last element or vector of
//   its tile has left, and reported to the job manager with its index, one per cycle.
// Latency: a command is held from the cycle after its acceptance; a fill report counts from the
//   next cycle; the free report is registered (one cycle after the release when no other waits).
// Handshakes: jm_tb_cmd valid/ready (ready = the command's slot is free); each order queue head
//   is valid/ready towards its read path; tb_jm_slot_free_o is a pulse with its slot index.
module vtm_tb_slot_ctrl
  import vtm_pkg::*;
#(
    parameter int unsigned SLOTS      = 2,
    parameter int unsigned FILL_CNT_W = 3
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Tile commands from the job manager
    input  logic                           jm_tb_cmd_valid_i,
    output logic                           jm_tb_cmd_ready_o,
    input  vtm_tile_cmd_t                  jm_tb_cmd_i,
    // Fill reports from the write side
    input  logic                           wr_fill_valid_i,
    input  logic          [ TB_SLOT_W-1:0] wr_fill_slot_i,
    input  logic          [FILL_CNT_W-1:0] wr_fill_count_i,
    input  logic                           wr_fill_err_i,
    // Oldest queued TILE_H slot, to the QR schedule
    output logic                           slot_h_valid_o,
    input  logic                           slot_h_pop_i,
    output logic          [ TB_SLOT_W-1:0] slot_h_slot_o,
    output logic                           slot_h_complete_o,
    // Oldest queued TILE_Y slot, to the replay read (complete: also every older H started)
    output logic                           slot_y_valid_o,
    input  logic                           slot_y_pop_i,
    output logic          [ TB_SLOT_W-1:0] slot_y_slot_o,
    output logic                           slot_y_complete_o,
    // Per-slot header and error flag, held until the slot is released
    output vtm_tile_hdr_t [     SLOTS-1:0] slot_hdr_o,
    output logic          [     SLOTS-1:0] slot_err_o,
    // Release requests: the last element (QR path) or vector (replay path) has left
    input  logic                           qr_slot_release_i,
    input  logic          [ TB_SLOT_W-1:0] qr_slot_release_slot_i,
    input  logic                           rep_slot_release_i,
    input  logic          [ TB_SLOT_W-1:0] rep_slot_release_slot_i,
    // Free report to the job manager
    output logic                           tb_jm_slot_free_o,
    output logic          [ TB_SLOT_W-1:0] tb_jm_slot_free_slot_o
);

  localparam int unsigned ElemsW = TB_ELEM_W + 1;
  localparam logic [SLOTS-1:0] SlotOne = 1;
  localparam int unsigned SlotIdxW = $clog2(SLOTS);

  if ((SLOTS < 2) || (SLOTS > TB_SLOTS_MAX)) begin : gen_slots_check
    $error("vtm_tb_slot_ctrl: SLOTS must be 2..TB_SLOTS_MAX");
  end

  logic          [          SLOTS-1:0]             cmd_held_q;
  logic          [          SLOTS-1:0]             cmd_held_d;
  logic          [          SLOTS-1:0][ElemsW-1:0] fill_cnt_q;
  logic          [          SLOTS-1:0][ElemsW-1:0] fill_cnt_d;
  logic          [          SLOTS-1:0]             err_q;
  logic          [          SLOTS-1:0]             err_d;
  logic          [          SLOTS-1:0][ElemsW-1:0] elems_q;
  vtm_tile_hdr_t [          SLOTS-1:0]             hdr_q;
  logic          [          SLOTS-1:0]             free_pend_q;
  logic          [          SLOTS-1:0]             free_pend_d;
  logic          [          SLOTS-1:0]             free_all;
  logic          [          SLOTS-1:0]             free_pick;
  logic          [      TB_SLOT_W-1:0]             free_pick_idx;
  logic                                            free_valid_q;
  logic          [      TB_SLOT_W-1:0]             free_slot_q;
  logic                                            cmd_take;
  logic          [          SLOTS-1:0]             slot_release;
  logic          [          SLOTS-1:0]             slot_cmd_take;
  logic          [          SLOTS-1:0]             slot_fill;
  logic                                            cmd_is_y;
  logic                                            h_order_in_ready;
  logic                                            y_order_in_ready;
  logic          [          SLOTS-1:0]             slot_complete;
  // TILE_H slots queued and not started; per TILE_Y slot, the older ones among them.
  logic          [          SLOTS-1:0]             h_wait_q;
  logic          [          SLOTS-1:0]             h_wait_d;
  logic          [          SLOTS-1:0]             h_start;
  logic          [          SLOTS-1:0][ SLOTS-1:0] y_dep_q;
  logic          [          SLOTS-1:0][ SLOTS-1:0] y_dep_d;
  // Queue levels are not needed.
  // verilator lint_off UNUSEDSIGNAL
  logic          [$clog2(SLOTS+1)-1:0]             unused_h_count;
  logic          [$clog2(SLOTS+1)-1:0]             unused_y_count;
  // verilator lint_on UNUSEDSIGNAL

  // A command is taken when its slot holds no command; its order queue then has room, since it
  // holds only slots with a command (the checker asserts the queue's ready with every command).
  assign jm_tb_cmd_ready_o = ~cmd_held_q[jm_tb_cmd_i.slot[SlotIdxW-1:0]];
  assign cmd_take = jm_tb_cmd_valid_i & jm_tb_cmd_ready_o;
  assign cmd_is_y = (jm_tb_cmd_i.hdr.kind == TILE_Y);

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_cmd_take[s] = cmd_take && (jm_tb_cmd_i.slot == TB_SLOT_W'(s));
      slot_release[s] = (qr_slot_release_i && (qr_slot_release_slot_i == TB_SLOT_W'(s)))
                        || (rep_slot_release_i && (rep_slot_release_slot_i == TB_SLOT_W'(s)));
      slot_fill[s] = wr_fill_valid_i && (wr_fill_slot_i == TB_SLOT_W'(s));
    end
  end

  // Command held flag: set by the command, cleared by the release.
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      cmd_held_d[s] = (cmd_held_q[s] & ~slot_release[s]) | slot_cmd_take[s];
    end
  end

  // Fill count and error flag: cleared by the release, advanced by every beat of the slot.
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      fill_cnt_d[s] = slot_release[s] ? '0 : fill_cnt_q[s];
      err_d[s]      = slot_release[s] ? 1'b0 : err_q[s];
      if (slot_fill[s]) begin
        fill_cnt_d[s] = fill_cnt_d[s] + ElemsW'(wr_fill_count_i);
        err_d[s]      = err_d[s] | wr_fill_err_i;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_complete[s] = cmd_held_q[s] && (fill_cnt_q[s] == elems_q[s]);
    end
  end

  // Free reports: the two read paths may release a slot each in one cycle; a released slot waits
  // in free_pend until reported, lowest index first. A slot is not commanded again before its
  // report (the job manager reuses only reported slots), so a pending bit is never set twice.
  always_comb begin
    free_all      = free_pend_q | slot_release;
    free_pick     = free_all & (~free_all + SlotOne);
    free_pend_d   = free_all & ~free_pick;
    free_pick_idx = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (free_pick[s]) begin
        free_pick_idx = free_pick_idx | TB_SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_held_q   <= '0;
      fill_cnt_q   <= '0;
      err_q        <= '0;
      free_pend_q  <= '0;
      free_valid_q <= 1'b0;
      free_slot_q  <= '0;
    end else begin
      cmd_held_q   <= cmd_held_d;
      fill_cnt_q   <= fill_cnt_d;
      err_q        <= err_d;
      free_pend_q  <= free_pend_d;
      free_valid_q <= (free_all != '0);
      free_slot_q  <= free_pick_idx;
    end
  end

  // Command payload: datapath registers, loaded by the command.
  for (genvar s = 0; s < SLOTS; s++) begin : gen_cmd_regs
    always_ff @(posedge clk_i) begin
      if (slot_cmd_take[s]) begin
        hdr_q[s]   <= jm_tb_cmd_i.hdr;
        elems_q[s] <= jm_tb_cmd_i.elems;
      end
    end
  end

  // Order of TILE_Y starts after TILE_H starts: an H slot waits from its command to its start; a
  // Y command takes the set of waiting H slots, and each H start clears its bit in every set. A
  // Y slot's set is only read while it is queued, so it needs no clear of its own.
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      h_start[s] = slot_h_pop_i && (slot_h_slot_o == TB_SLOT_W'(s));
    end
    h_wait_d = h_wait_q & ~h_start;
    y_dep_d  = y_dep_q;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      y_dep_d[s] = y_dep_q[s] & ~h_start;
      if (slot_cmd_take[s] && cmd_is_y) begin
        y_dep_d[s] = h_wait_q & ~h_start;
      end
      if (slot_cmd_take[s] && !cmd_is_y) begin
        h_wait_d[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_wait_q <= '0;
      y_dep_q  <= '0;
    end else begin
      h_wait_q <= h_wait_d;
      y_dep_q  <= y_dep_d;
    end
  end

  // Slots in command order per kind; each head is the next slot its read path starts.
  vtm_fifo #(
      .WIDTH(TB_SLOT_W),
      .DEPTH(SLOTS)
  ) u_h_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_take & ~cmd_is_y & h_order_in_ready),
      .in_ready_o (h_order_in_ready),
      .in_data_i  (jm_tb_cmd_i.slot),
      .out_valid_o(slot_h_valid_o),
      .out_ready_i(slot_h_pop_i),
      .out_data_o (slot_h_slot_o),
      .count_o    (unused_h_count)
  );

  vtm_fifo #(
      .WIDTH(TB_SLOT_W),
      .DEPTH(SLOTS)
  ) u_y_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_take & cmd_is_y & y_order_in_ready),
      .in_ready_o (y_order_in_ready),
      .in_data_i  (jm_tb_cmd_i.slot),
      .out_valid_o(slot_y_valid_o),
      .out_ready_i(slot_y_pop_i),
      .out_data_o (slot_y_slot_o),
      .count_o    (unused_y_count)
  );

  assign slot_h_complete_o = slot_complete[slot_h_slot_o[SlotIdxW-1:0]];
  assign slot_y_complete_o = slot_complete[slot_y_slot_o[SlotIdxW-1:0]]
                             && (y_dep_q[slot_y_slot_o[SlotIdxW-1:0]] == '0);
  assign slot_hdr_o = hdr_q;
  assign slot_err_o = err_q;
  assign tb_jm_slot_free_o = free_valid_q;
  assign tb_jm_slot_free_slot_o = free_slot_q;

endmodule
