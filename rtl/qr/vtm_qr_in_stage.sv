// vtm_qr_in_stage: input controller and stage S1 of the QR engine (IM 0 as the elements arrive).
// Function: takes the tile elements in the input schedule (H[i][0..NT-1], then y_v[i], row by
//   row). The first element of a tile claims the lowest free slot of the register bank (tags
//   cleared, the tile's header, error flag and sizes) and a stage slot of S2, which is loaded
//   with the bank slot at once; every element becomes one 2D operation of pass IM 0 on the 2D
//   processor: H[i][0] the vectoring of row i, the rest of the row its rotations (direction set
//   i). The results are written into the tile's bank slot, tagged 1; when the tile's last result
//   is written, S2 is told.
// Latency: element to bank write 11 cycles (the processor). One element per cycle.
// Handshakes: tb_qr valid/ready; ready is high inside a tile, and at a tile's first element only
//   when the bank has a free slot, S2 offers a stage slot and the global controller admits the
//   tile.
module vtm_qr_in_stage
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter int unsigned BANK_SLOTS = QR_BANK_SLOTS
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Elements from the tile buffer
    input  logic                          tb_qr_valid_i,
    output logic                          tb_qr_ready_o,
    input  vtm_qr_in_t                    tb_qr_data_i,
    // Admission of a new tile (global controller)
    input  logic                          admit_i,
    // Register bank: slot claim and result writes
    input  logic                          bank_free_any_i,
    input  logic          [QR_SLOT_W-1:0] bank_free_slot_i,
    output logic                          bank_claim_valid_o,
    output vtm_qr_meta_t                  bank_claim_meta_o,
    output vtm_qr_wr_t                    bank_wr_o,
    // To S2: load, done pulse
    input  logic                          s2_load_ready_i,
    output logic                          s2_load_valid_o,
    output logic          [QR_SLOT_W-1:0] s2_load_slot_o,
    output vtm_tile_hdr_t                 s2_load_hdr_o,
    output logic                          s2_load_busy_o,
    output logic                          s2_done_valid_o,
    output logic          [QR_SLOT_W-1:0] s2_done_slot_o
);

  localparam int unsigned InflW = 6;

  logic                                       in_tile_q;
  logic           [ QR_SLOT_W-1:0]            slot_q;
  logic           [  QR_ROW_W-1:0]            row_q;
  logic           [  QR_COL_W-1:0]            col_q;
  logic           [  QR_COL_W-1:0]            hcol_last_q;
  logic           [  QR_COL_W-1:0]            ycol_last_q;
  logic           [  QR_COL_W-1:0]            hcol_last;
  logic           [  QR_COL_W-1:0]            ycol_last;
  logic                                       take;
  logic                                       take_first;
  logic           [ QR_SLOT_W-1:0]            cur_slot;
  logic           [  QR_ROW_W-1:0]            cur_row;
  logic           [  QR_COL_W-1:0]            cur_col;
  vtm_qr_op_t                                 op;
  logic           [BANK_SLOTS-1:0]            tile_issued_q;
  logic           [BANK_SLOTS-1:0][InflW-1:0] inflight_q;
  logic                                       proc_valid;
  vtm_qr_op_t                                 proc_op;
  vtm_qr_w_t                                  proc_x;
  vtm_qr_w_t                                  proc_y;
  vtm_qr_re_dir_t                             proc_dir;

  assign tb_qr_ready_o = in_tile_q | (bank_free_any_i & s2_load_ready_i & admit_i);
  assign take = tb_qr_valid_i & tb_qr_ready_o;
  assign take_first = take & ~in_tile_q;
  assign cur_slot = in_tile_q ? slot_q : bank_free_slot_i;
  assign cur_row = in_tile_q ? row_q : '0;
  assign cur_col = in_tile_q ? col_q : '0;
  // The sizes come with the first element (hdr is valid with first) and are held for the tile.
  assign hcol_last = in_tile_q ? hcol_last_q : tb_qr_data_i.hdr.params.nt - 1'b1;
  assign ycol_last = in_tile_q ? ycol_last_q : QR_COL_W'(NT_MAX) + tb_qr_data_i.hdr.nvec - 1'b1;

  // Position of the next element: column j of H, then y columns NT_MAX .. NT_MAX + nvec - 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tile_q   <= 1'b0;
      slot_q      <= '0;
      row_q       <= '0;
      col_q       <= '0;
      hcol_last_q <= '0;
      ycol_last_q <= '0;
    end else if (take) begin
      in_tile_q <= ~tb_qr_data_i.last;
      if (take_first) begin
        slot_q      <= bank_free_slot_i;
        hcol_last_q <= hcol_last;
        ycol_last_q <= ycol_last;
      end
      if (cur_col == hcol_last) begin
        col_q <= QR_COL_W'(NT_MAX);
        row_q <= cur_row;
      end else if (cur_col == ycol_last) begin
        col_q <= '0;
        row_q <= cur_row + 1'b1;
      end else begin
        col_q <= cur_col + 1'b1;
        row_q <= cur_row;
      end
    end
  end

  always_comb begin
    op      = '0;
    op.slot = cur_slot;
    op.pass = '0;
    op.kind = QR_OP_IM;
    op.vec  = (cur_col == '0);
    op.col  = cur_col;
    op.row  = cur_row;
    op.set  = cur_row;
  end

  // The elements of a row come in order, the vectoring first, and rows and tiles one after the
  // other, so every rotation reaches each micro-rotation stage after its own vectoring and
  // before the next one: one direction register per stage is enough (op.slot carries the bank
  // slot for the write-back only).
  vtm_qr_proc2d #(
      .SLOTS      (1),
      .SETS       (1),
      .OPERAND_REG(1'b0),
      .DIR_READ   (1'b0)
  ) u_proc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take),
      .in_op_i    (op),
      .in_x_i     (vtm_qr_w_t'(tb_qr_data_i.sample.re) <<< QR_IN_SHIFT),
      .in_y_i     (vtm_qr_w_t'(tb_qr_data_i.sample.im) <<< QR_IN_SHIFT),
      .out_valid_o(proc_valid),
      .out_op_o   (proc_op),
      .out_x_o    (proc_x),
      .out_y_o    (proc_y),
      .out_dir_o  (proc_dir)
  );

  // Claim of a bank slot with the first element: the tile's header, error flag and sizes; S2
  // is loaded with it in the same cycle.
  always_comb begin
    bank_claim_valid_o       = take_first;
    bank_claim_meta_o        = '0;
    bank_claim_meta_o.hdr    = tb_qr_data_i.hdr;
    bank_claim_meta_o.err    = tb_qr_data_i.err;
    bank_claim_meta_o.rec.nr = tb_qr_data_i.hdr.params.nr;
    bank_claim_meta_o.rec.nt = tb_qr_data_i.hdr.params.nt;
    s2_load_valid_o          = take_first;
    s2_load_slot_o           = bank_free_slot_i;
    s2_load_hdr_o            = tb_qr_data_i.hdr;
    s2_load_busy_o           = 1'b1;
  end

  // Results into the tile's bank slot.
  always_comb begin
    bank_wr_o                   = '0;
    bank_wr_o.valid             = proc_valid;
    bank_wr_o.slot              = proc_op.slot;
    bank_wr_o.col               = proc_op.col;
    bank_wr_o.we[proc_op.row]   = 2'b11;
    bank_wr_o.data[proc_op.row] = '{re: proc_x, im: proc_y};
    bank_wr_o.tag               = QR_TAG_W'(1);
    bank_wr_o.rec_we            = proc_op.vec;
    bank_wr_o.rec_pass          = '0;
    bank_wr_o.rec_row           = proc_op.row;
    bank_wr_o.rec_dir           = proc_dir;
  end

  // Per bank slot: results in flight and whether the tile's last element has been taken; the
  // done pulse follows the write of the last result.
  logic [BANK_SLOTS-1:0] iss;
  logic [BANK_SLOTS-1:0] wr;

  always_comb begin
    for (int unsigned s = 0; s < BANK_SLOTS; s++) begin
      iss[s] = take && (cur_slot == QR_SLOT_W'(s));
      wr[s]  = proc_valid && (proc_op.slot == QR_SLOT_W'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_issued_q   <= '0;
      inflight_q      <= '0;
      s2_done_valid_o <= 1'b0;
      s2_done_slot_o  <= '0;
    end else begin
      s2_done_valid_o <= 1'b0;
      for (int unsigned s = 0; s < BANK_SLOTS; s++) begin
        inflight_q[s] <= inflight_q[s] + InflW'(iss[s]) - InflW'(wr[s]);
        if (take_first && (cur_slot == QR_SLOT_W'(s))) begin
          tile_issued_q[s] <= 1'b0;
        end
        if (iss[s] && tb_qr_data_i.last) begin
          tile_issued_q[s] <= 1'b1;
        end
        if (tile_issued_q[s] && wr[s] && (inflight_q[s] == InflW'(1'b1))) begin
          tile_issued_q[s] <= 1'b0;
          s2_done_valid_o  <= 1'b1;
          s2_done_slot_o   <= QR_SLOT_W'(s);
        end
      end
    end
  end

  // The element position is counted here; proc_op carries the rest for the record and bank.
  logic unused_signals;
  assign unused_signals = ^{tb_qr_data_i.first, proc_op.pass, proc_op.kind, proc_op.part,
                            proc_op.set, proc_op.coarse};

endmodule
