// vtm_tb_slot_ctrl: tile commands and per-slot state of the tile buffer.
// Function: accepts a tile command when its slot is free, keeps the command (header, element
//   count) per slot, counts the elements the beats have written into each slot (beats may come
//   before, with or after the command), ORs the beats' error flags per slot, and queues the slots
//   in command order for the read schedule. A slot is complete when its command is held and its
//   fill count equals the command's element count. A slot is released (state cleared, credit
//   pulse to the job manager) when the last element of its tile has left the tile buffer.
// Latency: a command is held from the cycle after its acceptance; a fill report counts from the
//   next cycle; the release pulse is registered (one cycle after the release request).
// Handshakes: jm_tb_cmd valid/ready (ready = the command's slot is free); order queue head is
//   valid/ready towards the read schedule (popped when the schedule issues a tile's last read).
module vtm_tb_slot_ctrl
  import vtm_pkg::*;
#(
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
    input  logic                           wr_fill_slot_i,
    input  logic          [FILL_CNT_W-1:0] wr_fill_count_i,
    input  logic                           wr_fill_err_i,
    // Next slot to drain, in command order, to the read schedule
    output logic                           slot_sched_valid_o,
    input  logic                           slot_sched_ready_i,
    output logic                           slot_sched_slot_o,
    output logic                           slot_sched_complete_o,
    // Per-slot header and error flag, held until the slot is released
    output vtm_tile_hdr_t [  TB_SLOTS-1:0] slot_hdr_o,
    output logic          [  TB_SLOTS-1:0] slot_err_o,
    // Release request: the last element of the slot's tile has left the tile buffer
    input  logic                           out_slot_release_i,
    input  logic                           out_slot_release_slot_i,
    // Credit to the job manager
    output logic                           tb_jm_slot_free_o
);

  localparam int unsigned ElemsW = TB_ELEM_W + 1;

  if (TB_SLOTS != 2) begin : gen_slots_check
    $error("vtm_tb_slot_ctrl: the slot index is one bit; TB_SLOTS must be 2");
  end

  logic          [          TB_SLOTS-1:0]             cmd_held_q;
  logic          [          TB_SLOTS-1:0]             cmd_held_d;
  logic          [          TB_SLOTS-1:0][ElemsW-1:0] fill_cnt_q;
  logic          [          TB_SLOTS-1:0][ElemsW-1:0] fill_cnt_d;
  logic          [          TB_SLOTS-1:0]             err_q;
  logic          [          TB_SLOTS-1:0]             err_d;
  logic          [          TB_SLOTS-1:0][ElemsW-1:0] elems_q;
  vtm_tile_hdr_t [          TB_SLOTS-1:0]             hdr_q;
  logic                                               slot_free_q;
  logic                                               cmd_take;
  logic          [          TB_SLOTS-1:0]             slot_release;
  logic          [          TB_SLOTS-1:0]             slot_cmd_take;
  logic          [          TB_SLOTS-1:0]             slot_fill;
  logic                                               order_in_ready;
  logic          [          TB_SLOTS-1:0]             slot_complete;
  logic          [$clog2(TB_SLOTS+1)-1:0]             unused_order_count;

  // A command is taken when its slot holds no command; the order queue then has room, since it
  // holds only slots with a command (the checker asserts order_in_ready with every command).
  assign jm_tb_cmd_ready_o = ~cmd_held_q[jm_tb_cmd_i.slot[0]];
  assign cmd_take = jm_tb_cmd_valid_i & jm_tb_cmd_ready_o;

  always_comb begin
    for (int unsigned s = 0; s < TB_SLOTS; s++) begin
      slot_cmd_take[s] = cmd_take && (jm_tb_cmd_i.slot[0] == 1'(s));
      slot_release[s]  = out_slot_release_i && (out_slot_release_slot_i == 1'(s));
      slot_fill[s]     = wr_fill_valid_i && (wr_fill_slot_i == 1'(s));
    end
  end

  // Command held flag: set by the command, cleared by the release.
  always_comb begin
    for (int unsigned s = 0; s < TB_SLOTS; s++) begin
      cmd_held_d[s] = (cmd_held_q[s] & ~slot_release[s]) | slot_cmd_take[s];
    end
  end

  // Fill count and error flag: cleared by the release, advanced by every beat of the slot.
  always_comb begin
    for (int unsigned s = 0; s < TB_SLOTS; s++) begin
      fill_cnt_d[s] = slot_release[s] ? '0 : fill_cnt_q[s];
      err_d[s]      = slot_release[s] ? 1'b0 : err_q[s];
      if (slot_fill[s]) begin
        fill_cnt_d[s] = fill_cnt_d[s] + ElemsW'(wr_fill_count_i);
        err_d[s]      = err_d[s] | wr_fill_err_i;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < TB_SLOTS; s++) begin
      slot_complete[s] = cmd_held_q[s] && (fill_cnt_q[s] == elems_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_held_q  <= '0;
      fill_cnt_q  <= '0;
      err_q       <= '0;
      slot_free_q <= 1'b0;
    end else begin
      cmd_held_q  <= cmd_held_d;
      fill_cnt_q  <= fill_cnt_d;
      err_q       <= err_d;
      slot_free_q <= out_slot_release_i;
    end
  end

  // Command payload: datapath registers, loaded by the command.
  for (genvar s = 0; s < TB_SLOTS; s++) begin : gen_cmd_regs
    always_ff @(posedge clk_i) begin
      if (slot_cmd_take[s]) begin
        hdr_q[s]   <= jm_tb_cmd_i.hdr;
        elems_q[s] <= jm_tb_cmd_i.elems;
      end
    end
  end

  // Slots in command order; the head is the next slot the read schedule drains.
  vtm_fifo #(
      .WIDTH(1),
      .DEPTH(TB_SLOTS)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_take & order_in_ready),
      .in_ready_o (order_in_ready),
      .in_data_i  (jm_tb_cmd_i.slot[0]),
      .out_valid_o(slot_sched_valid_o),
      .out_ready_i(slot_sched_ready_i),
      .out_data_o (slot_sched_slot_o),
      .count_o    (unused_order_count)
  );

  assign slot_sched_complete_o = slot_complete[slot_sched_slot_o];
  assign slot_hdr_o = hdr_q;
  assign slot_err_o = err_q;
  assign tb_jm_slot_free_o = slot_free_q;


endmodule
