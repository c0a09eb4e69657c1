// vtm_tile_buf_chk: assertions for vtm_tile_buf, bound into every instance (bind at the end).
// Function: the three valid/ready interfaces follow the handshake rules (vtm_hs_chk); tile
//   commands name a built slot and have legal sizes and an element count that matches their
//   kind (TILE_H: NR*NT + nvec*NR, TILE_Y: nvec*NR); beats carry at least one valid lane and none
//   above the bus width; a shadow of the slot state (commands, fill counts, releases: a QR
//   tile's last element releases the oldest TILE_H slot, a replay tile's last vector the oldest
//   TILE_Y slot) checks that no beat lands in a complete or draining slot, that no slot is
//   overfilled, and that every free report names a released, not yet reported slot; the bank
//   write and read selects (bank: a slot's lane) are one-hot or zero and never meet in one
//   bank; each beat's lanes go to the two row RAMs (even, odd rows) without overlap, and no row
//   RAM reads the word it writes in the same cycle; the output queues
//   and the slot order queue always take what they are given; output elements are framed (first
//   after last) and never X; replay vectors come in order 0..nvec-1 with last on the final one
//   and zero above NR.
module vtm_tile_buf_chk
  import vtm_pkg::*;
#(
    parameter  int unsigned AXI_DW = 128,
    parameter  int unsigned SLOTS  = 2,
    localparam int unsigned Lanes  = AXI_DW / 32,
    localparam int unsigned RowAw  = $clog2(SLOTS) + $clog2(TB_SLOT_ELEMS / Lanes) - 1
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     jm_tb_cmd_valid_i,
    input logic                                     jm_tb_cmd_ready_o,
    input vtm_tile_cmd_t                            jm_tb_cmd_i,
    input logic                                     rd_tb_valid_i,
    input vtm_tb_beat_t                             rd_tb_beat_i,
    input logic                                     tb_jm_slot_free_o,
    input logic          [TB_SLOT_W-1:0]            tb_jm_slot_free_slot_o,
    input logic                                     tb_qr_valid_o,
    input logic                                     tb_qr_ready_i,
    input vtm_qr_in_t                               tb_qr_data_o,
    input logic                                     tb_rep_valid_o,
    input logic                                     tb_rep_ready_i,
    input vtm_rep_in_t                              tb_rep_data_o,
    // Internal selects and queue flags
    input logic          [    SLOTS-1:0][Lanes-1:0] wr_bank_we,
    input logic                                     rd_req_valid,
    input logic          [TB_SLOT_W-1:0]            rd_req_slot,
    input logic          [TB_SLOT_W-1:0]            rep_rd_slot,
    input logic          [    Lanes-1:0]            rep_rd_re,
    input logic          [TB_ELEM_W-1:0]            rd_req_elem,
    input logic                                     rd_valid_q,
    input logic                                     out_fifo_in_ready,
    input logic                                     order_fifo_in_ready,
    // Row RAMs (index: row parity): lanes written, write address, QR and replay copies' reads
    input logic          [          1:0][Lanes-1:0] row_lane_we,
    input logic          [          1:0][RowAw-1:0] row_waddr,
    // The RAMs' write ports (the write register, shared by both copies), per parity
    input logic          [          1:0]            row_ram_we,
    input logic          [          1:0][RowAw-1:0] row_ram_waddr,
    input logic          [          1:0]            row_qr_re,
    input logic          [          1:0][RowAw-1:0] row_qr_raddr,
    input logic          [          1:0]            row_rep_re,
    input logic          [          1:0][RowAw-1:0] row_rep_raddr
);

  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned ElemsW = TB_ELEM_W + 1;

  vtm_hs_chk #(
      .WIDTH($bits(vtm_tile_cmd_t))
  ) u_cmd_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(jm_tb_cmd_valid_i),
      .ready_i(jm_tb_cmd_ready_o),
      .data_i (jm_tb_cmd_i)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_rep_in_t))
  ) u_rep_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tb_rep_valid_o),
      .ready_i(tb_rep_ready_i),
      .data_i (tb_rep_data_o)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_qr_in_t))
  ) u_qr_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tb_qr_valid_o),
      .ready_i(tb_qr_ready_i),
      .data_i (tb_qr_data_o)
  );

  // Shadow slot state, built from the ports only.
  logic         [      SLOTS-1:0]             sh_held_q;
  logic         [      SLOTS-1:0][ElemsW-1:0] sh_fill_q;
  logic         [      SLOTS-1:0][ElemsW-1:0] sh_elems_q;
  logic         [      SLOTS-1:0]             sh_pend_q;
  logic                                       sh_beat_valid_q;
  vtm_tb_beat_t                               sh_beat_q;
  logic                                       out_last_pop;
  logic                                       rep_last_pop;
  logic                                       out_in_tile_q;
  logic         [       YT_W-1:0]             rep_vec_q;
  logic         [     ElemsW-1:0]             beat_count;
  logic         [      SLOTS-1:0]             sh_complete;
  logic         [Lanes*SLOTS-1:0]             bank_re_flat;
  logic         [Lanes*SLOTS-1:0]             bank_we_flat;
  logic         [Lanes*SLOTS-1:0]             bank_rep_flat;

  assign out_last_pop = tb_qr_valid_o & tb_qr_ready_i & tb_qr_data_o.last;
  assign rep_last_pop = tb_rep_valid_o & tb_rep_ready_i & tb_rep_data_o.last;

  always_comb begin
    beat_count = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      beat_count = beat_count + ElemsW'(sh_beat_q.lane_valid[j]);
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      sh_complete[s] = sh_held_q[s] && (sh_fill_q[s] == sh_elems_q[s]);
    end
  end

  // Each read path drains its kind's slots in command order, so the slot released by a tile's
  // last element (QR) or vector (replay) is the oldest held one of that kind.
  logic [TB_SLOT_W-1:0] sh_h_order_q[$];
  logic [TB_SLOT_W-1:0] sh_y_order_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_held_q       <= '0;
      sh_fill_q       <= '0;
      sh_pend_q       <= '0;
      sh_beat_valid_q <= 1'b0;
      out_in_tile_q   <= 1'b0;
      rep_vec_q       <= '0;
      sh_h_order_q.delete();
      sh_y_order_q.delete();
    end else begin
      sh_beat_valid_q <= rd_tb_valid_i;
      sh_beat_q       <= rd_tb_beat_i;
      if (tb_qr_valid_o && tb_qr_ready_i) begin
        out_in_tile_q <= ~tb_qr_data_o.last;
      end
      if (tb_rep_valid_o && tb_rep_ready_i) begin
        rep_vec_q <= tb_rep_data_o.last ? '0 : rep_vec_q + 1'b1;
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (sh_beat_valid_q && (sh_beat_q.slot == TB_SLOT_W'(s))) begin
          sh_fill_q[s] <= sh_fill_q[s] + beat_count;
        end
      end
      if (tb_jm_slot_free_o) begin
        sh_pend_q[tb_jm_slot_free_slot_o] <= 1'b0;
      end
      if (out_last_pop && (sh_h_order_q.size() != 0)) begin
        sh_held_q[sh_h_order_q[0]] <= 1'b0;
        sh_fill_q[sh_h_order_q[0]] <= '0;
        sh_pend_q[sh_h_order_q[0]] <= 1'b1;
        void'(sh_h_order_q.pop_front());
      end
      if (rep_last_pop && (sh_y_order_q.size() != 0)) begin
        sh_held_q[sh_y_order_q[0]] <= 1'b0;
        sh_fill_q[sh_y_order_q[0]] <= '0;
        sh_pend_q[sh_y_order_q[0]] <= 1'b1;
        void'(sh_y_order_q.pop_front());
      end
      if (jm_tb_cmd_valid_i && jm_tb_cmd_ready_o) begin
        sh_held_q[jm_tb_cmd_i.slot]  <= 1'b1;
        sh_elems_q[jm_tb_cmd_i.slot] <= jm_tb_cmd_i.elems;
        if (jm_tb_cmd_i.hdr.kind == TILE_Y) begin
          sh_y_order_q.push_back(jm_tb_cmd_i.slot);
        end else begin
          sh_h_order_q.push_back(jm_tb_cmd_i.slot);
        end
      end
    end
  end

  a_cmd_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jm_tb_cmd_valid_i |-> 32'(jm_tb_cmd_i.slot) < SLOTS)
  else $error("%m: command for slot %0d, which is not built", jm_tb_cmd_i.slot);

  a_cmd_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jm_tb_cmd_valid_i |-> !sh_pend_q[jm_tb_cmd_i.slot])
  else $error("%m: command for slot %0d before its release was reported", jm_tb_cmd_i.slot);

  a_free_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_jm_slot_free_o |-> sh_pend_q[tb_jm_slot_free_slot_o])
  else $error("%m: free report for slot %0d, which was not released", tb_jm_slot_free_slot_o);

  a_rep_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_rep_valid_o |-> tb_rep_data_o.vec == rep_vec_q && tb_rep_data_o.hdr.kind == TILE_Y
      && tb_rep_data_o.last == (tb_rep_data_o.vec == tb_rep_data_o.hdr.nvec - 1'b1))
  else $error("%m: replay vectors out of order or last flag wrong");

  a_rep_zero_above_nr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_rep_valid_o |-> ((tb_rep_data_o.hdr.params.nr >= 4) || (tb_rep_data_o.y[3] == '0))
      && ((tb_rep_data_o.hdr.params.nr >= 3) || (tb_rep_data_o.y[2] == '0))
      && ((tb_rep_data_o.hdr.params.nr >= 2) || (tb_rep_data_o.y[1] == '0))
      && !$isunknown(
      {tb_rep_data_o.vec, tb_rep_data_o.last, tb_rep_data_o.err}
  ))
  else $error("%m: replay vector element above NR not zero, or X on its flags");

  a_qr_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_qr_valid_o |-> tb_qr_data_o.hdr.kind == TILE_H)
  else $error("%m: TILE_Y element sent to the QR engine");

  a_cmd_sizes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jm_tb_cmd_valid_i |-> jm_tb_cmd_i.hdr.params.nt >= 1 && jm_tb_cmd_i.hdr.params.nt <= NT_MAX
      && jm_tb_cmd_i.hdr.params.nr >= jm_tb_cmd_i.hdr.params.nt
      && jm_tb_cmd_i.hdr.params.nr <= NR_MAX
      && jm_tb_cmd_i.hdr.nvec >= 1 && jm_tb_cmd_i.hdr.nvec <= Y_PER_TILE)
  else $error("%m: illegal tile sizes");

  a_cmd_elems :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jm_tb_cmd_valid_i |-> int'(jm_tb_cmd_i.elems) == int'(jm_tb_cmd_i.hdr.params.nr)
      * ((jm_tb_cmd_i.hdr.kind == TILE_H ? int'(jm_tb_cmd_i.hdr.params.nt) : 0)
      + int'(jm_tb_cmd_i.hdr.nvec)))
  else $error("%m: command elems %0d does not match its kind and sizes", jm_tb_cmd_i.elems);

  a_cmd_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    jm_tb_cmd_valid_i && jm_tb_cmd_ready_o |-> order_fifo_in_ready)
  else $error("%m: command taken while the slot order queue is full");

  a_beat_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_tb_valid_i |-> rd_tb_beat_i.lane_valid[Lanes-1:0] != '0
      && (rd_tb_beat_i.lane_valid >> Lanes) == '0)
  else $error("%m: beat without a valid lane or with a lane above the bus width");

  a_beat_not_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_beat_valid_q |-> !sh_complete[sh_beat_q.slot])
  else $error("%m: beat for slot %0d, which is complete or draining", sh_beat_q.slot);

  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot_chk
    a_no_overfill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sh_held_q[s] |-> sh_fill_q[s] <= sh_elems_q[s])
    else $error("%m: slot %0d holds more elements than its command", s);
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      for (int unsigned b = 0; b < Lanes; b++) begin
        bank_we_flat[s*Lanes+b] = wr_bank_we[s][b];
        bank_re_flat[s*Lanes+b]  = rd_req_valid && (rd_req_slot == TB_SLOT_W'(s))
                                   && (rd_req_elem[LaneW-1:0] == LaneW'(b));
        bank_rep_flat[s*Lanes+b] = rep_rd_re[b] && (rep_rd_slot == TB_SLOT_W'(s));
      end
    end
  end

  a_paths_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bank_re_flat & bank_rep_flat) == '0 && (bank_we_flat & bank_rep_flat) == '0)
  else $error("%m: replay read meets a QR read or a write in one bank");

  a_read_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_re_flat))
  else $error("%m: more than one bank read in a cycle");

  for (genvar b = 0; b < Lanes; b++) begin : gen_bank_chk
    logic [SLOTS-1:0] bank_slot_we;
    for (genvar s = 0; s < SLOTS; s++) begin : gen_slot_we
      assign bank_slot_we[s] = wr_bank_we[s][b];
    end
    a_write_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_slot_we))
    else $error("%m: bank %0d written in both slots", b);
  end

  a_no_bank_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_we_flat & bank_re_flat) == '0)
  else $error("%m: bank written and read in the same cycle");

  // Row RAMs: the lanes of the beat being written (any slot) split between the two RAMs.
  logic [Lanes-1:0] beat_lanes;
  always_comb begin
    beat_lanes = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      beat_lanes = beat_lanes | wr_bank_we[s];
    end
  end

  a_row_lanes_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (row_lane_we[0] & row_lane_we[1]) == '0 && (row_lane_we[0] | row_lane_we[1]) == beat_lanes)
  else
    $error(
        "%m: beat lanes %b not split between the row RAMs (%b, %b)",
        beat_lanes,
        row_lane_we[0],
        row_lane_we[1]
    );

  for (genvar p = 0; p < 2; p++) begin : gen_row_chk
    a_row_qr_rdw :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_ram_we[p] && row_qr_re[p] |-> row_ram_waddr[p] != row_qr_raddr[p])
    else $error("%m: row RAM %0d (QR copy) reads the word it writes", p);

    a_row_rep_rdw :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_ram_we[p] && row_rep_re[p] |-> row_ram_waddr[p] != row_rep_raddr[p])
    else $error("%m: row RAM %0d (replay copy) reads the word it writes", p);
  end

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_q |-> out_fifo_in_ready)
  else $error("%m: read data with no room in the output queue");

  a_out_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_qr_valid_o |-> tb_qr_data_o.first == !out_in_tile_q)
  else $error("%m: element framing broken (first flag)");

  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_qr_valid_o |-> !$isunknown(
      {tb_qr_data_o.first, tb_qr_data_o.last, tb_qr_data_o.err}
  ))
  else $error("%m: X on the element flags");

endmodule

bind vtm_tile_buf vtm_tile_buf_chk #(
    .AXI_DW(AXI_DW),
    .SLOTS (SLOTS)
) u_vtm_tile_buf_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .jm_tb_cmd_valid_i     (jm_tb_cmd_valid_i),
    .jm_tb_cmd_ready_o     (jm_tb_cmd_ready_o),
    .jm_tb_cmd_i           (jm_tb_cmd_i),
    .rd_tb_valid_i         (rd_tb_valid_i),
    .rd_tb_beat_i          (rd_tb_beat_i),
    .tb_jm_slot_free_o     (tb_jm_slot_free_o),
    .tb_jm_slot_free_slot_o(tb_jm_slot_free_slot_o),
    .tb_qr_valid_o         (tb_qr_valid_o),
    .tb_qr_ready_i         (tb_qr_ready_i),
    .tb_qr_data_o          (tb_qr_data_o),
    .tb_rep_valid_o        (tb_rep_valid_o),
    .tb_rep_ready_i        (tb_rep_ready_i),
    .tb_rep_data_o         (tb_rep_data_o),
    .wr_bank_we            (wr_bank_we),
    .rd_req_valid          (rd_req_valid),
    .rd_req_slot           (rd_req_slot),
    .rep_rd_slot           (rep_rd_slot),
    .rep_rd_re             (rep_rd_re),
    .rd_req_elem           (rd_req_elem),
    .rd_valid_q            (rd_valid_q),
    .out_fifo_in_ready     (unused_out_in_ready),
    .order_fifo_in_ready   (u_slot_ctrl.h_order_in_ready & u_slot_ctrl.y_order_in_ready),
    .row_lane_we           ({gen_par[1].par_lane_we, gen_par[0].par_lane_we}),
    .row_waddr             ({gen_par[1].par_waddr, gen_par[0].par_waddr}),
    .row_ram_we            ({gen_par[1].par_we_q, gen_par[0].par_we_q}),
    .row_ram_waddr         ({gen_par[1].par_waddr_q, gen_par[0].par_waddr_q}),
    .row_qr_re             ({gen_par[1].par_qr_re, gen_par[0].par_qr_re}),
    .row_qr_raddr          ({gen_par[1].par_qr_raddr, gen_par[0].par_qr_raddr}),
    .row_rep_re            ({gen_par[1].par_rep_re, gen_par[0].par_rep_re}),
    .row_rep_raddr         ({gen_par[1].par_rep_raddr, gen_par[0].par_rep_raddr})
);
