// vtm_qr_stage: one compute stage of the QR engine (S2, S3 or S4): stage controller, operand
//   multiplexer bank and CORDIC processor (the thesis, section 5.5), on the shared register bank.
// Function: holds up to SLOTS tiles, each by the index of its register bank slot. A tile arrives
//   from the previous stage as that index, possibly with the previous stage's operations still
//   in flight (their results go to the bank as usual, and the previous stage signals when the
//   last one is written). Each stage slot's sequencer presents the stage's operations for its
//   tile in order; an operation issues when every word it reads carries the tag of its pass (the
//   read port of its bank slot, vtm_qr_bank_rd, checks it); the oldest tile goes first, one
//   operation per cycle. The operand multiplexers route the column that port reads to the
//   processor lanes; results are written back in place and
//   tagged with pass + 1. When a tile has issued all its operations and the previous stage has
//   finished with it, its bank slot index is handed to the next stage in arrival order; results
//   still in this stage's processor are written to the same bank slot, and the next stage is
//   told when the last one has been written.
// Latency: operation issue to write-back is the processor latency (S2 27, S3 21, S4 12 cycles);
//   hand-over 1 cycle.
// Handshakes: load (prev_load_ready_o then prev_load_valid_i) and the done pulses between
//   neighbouring stages; no interface stalls a processor.
module vtm_qr_stage
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter vtm_qr_stage_e STAGE      = QR_S4,
    parameter int unsigned   SLOTS      = 2,
    parameter int unsigned   BANK_SLOTS = QR_BANK_SLOTS
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // From the previous stage: load (the tile's bank slot and header), done pulse
    output logic                                           prev_load_ready_o,
    input  logic                                           prev_load_valid_i,
    input  logic          [ QR_SLOT_W-1:0]                 prev_load_slot_i,
    input  vtm_tile_hdr_t                                  prev_load_hdr_i,
    input  logic                                           prev_load_busy_i,
    input  logic                                           prev_done_valid_i,
    input  logic          [ QR_SLOT_W-1:0]                 prev_done_slot_i,
    // To the next stage
    input  logic                                           next_load_ready_i,
    output logic                                           next_load_valid_o,
    output logic          [ QR_SLOT_W-1:0]                 next_load_slot_o,
    output vtm_tile_hdr_t                                  next_load_hdr_o,
    output logic                                           next_load_busy_o,
    output logic                                           next_done_valid_o,
    output logic          [ QR_SLOT_W-1:0]                 next_done_slot_o,
    // Bank read ports (vtm_qr_bank_rd): each slot's next operation, its readiness, and per bank
    // slot the column that operation reads
    output logic          [     SLOTS-1:0]                 rdy_valid_o,
    output logic          [     SLOTS-1:0][BANK_SLOTS-1:0] rdy_slot_o,
    output vtm_qr_op_t    [     SLOTS-1:0]                 rdy_op_o,
    input  logic          [     SLOTS-1:0]                 rdy_ok_i,
    input  vtm_qr_cw_t    [BANK_SLOTS-1:0][    NR_MAX-1:0] rd_col_i,
    // Shared register bank: tile headers, and this stage's result writes
    input  vtm_qr_meta_t  [BANK_SLOTS-1:0]                 bank_meta_i,
    output vtm_qr_wr_t                                     bank_wr_o,
    // Status: stage slots holding a tile; an operation issued
    output logic          [     SLOTS-1:0]                 busy_o,
    output logic                                           issue_o
);

  localparam int unsigned SlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned Lanes = (STAGE == QR_S2) ? 4 : ((STAGE == QR_S3) ? 3 : 2);
  localparam int unsigned InflW = 6;

  if ((STAGE == QR_S1) || (SLOTS > QR_SLOT_MAX) || (BANK_SLOTS > QR_SLOT_MAX)) begin : gen_check
    $error("vtm_qr_stage: STAGE must be S2, S3 or S4 and SLOTS at most QR_SLOT_MAX");
  end

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_ACTIVE = 2'd1,  // operations to issue, or waiting for the hand-over
    SLOT_DRAIN  = 2'd2   // handed over; results still in the processor are written
  } vtm_qr_slot_e;

  // ---------------------------------------------------------------------------------------------
  // Stage controller: slot states, sequencers, issue arbitration, hand-over.
  // ---------------------------------------------------------------------------------------------
  vtm_qr_slot_e   [          SLOTS-1:0]                 state_q;
  logic           [          SLOTS-1:0][ QR_SLOT_W-1:0] bslot_q;  // bank slot of each stage slot
  // The same bank slot one-hot, for the read port requests only (a register of its own keeps
  // the operand and write-back selects' load off the read ports' path).
  logic           [          SLOTS-1:0][BANK_SLOTS-1:0] rdy_slot_q;
  logic           [          SLOTS-1:0]                 prev_busy_q;
  logic           [          SLOTS-1:0][     InflW-1:0] inflight_q;
  logic           [          SlotW-1:0]                 free_slot;  // lowest free stage slot
  logic           [          SLOTS-1:0]                 seq_valid;
  vtm_qr_op_t     [          SLOTS-1:0]                 seq_op;
  logic           [          SLOTS-1:0]                 seq_done;
  logic           [          SLOTS-1:0]                 seq_ready;
  logic           [          SLOTS-1:0]                 seq_take;
  logic           [          SLOTS-1:0]                 slot_load;
  logic           [          SLOTS-1:0]                 slot_wb;
  logic           [          SLOTS-1:0]                 slot_hand;
  logic           [          SLOTS-1:0]                 slot_done;
  logic                                                 order_valid;
  logic           [          SlotW-1:0]                 order_head;
  logic                                                 order_pop;
  logic                                                 order_in_ready;
  logic           [$clog2(SLOTS+1)-1:0]                 unused_order_count;
  logic                                                 free_any;
  logic                                                 issue;
  // The processor takes an operation in this cycle (S3's folded processor: not every cycle).
  logic                                                 proc_ready;
  logic           [          SlotW-1:0]                 issue_slot;
  vtm_qr_op_t                                           issue_op;
  logic                                                 hand;
  logic                                                 proc_valid;
  vtm_qr_op_t                                           proc_op;
  logic           [          SlotW-1:0]                 proc_slot;
  vtm_qr_w_t      [                3:0]                 proc_x;
  vtm_qr_re_dir_t                                       proc_dir;
  vtm_qr_wr_t                                           wb;
  vtm_qr_cw_t     [         NR_MAX-1:0]                 rd_data;

  // Lowest free stage slot, offered to the previous stage.
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (state_q[s] == SLOT_FREE) begin
        free_any  = 1'b1;
        free_slot = SlotW'(unsigned'(s));
      end
    end
  end

  assign prev_load_ready_o = free_any;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_load[s] = prev_load_valid_i && (free_slot == SlotW'(s));
    end
  end

  // Stage slots in arrival order: the head is the next to hand over.
  vtm_fifo #(
      .WIDTH(SlotW),
      .DEPTH(SLOTS)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prev_load_valid_i),
      .in_ready_o (order_in_ready),
      .in_data_i  (free_slot),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (unused_order_count)
  );

  for (genvar s = 0; s < SLOTS; s++) begin : gen_seq
    vtm_qr_seq #(
        .STAGE(STAGE)
    ) u_seq (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (slot_load[s]),
        .start_nr_i  (prev_load_hdr_i.params.nr),
        .start_nt_i  (prev_load_hdr_i.params.nt),
        .start_nvec_i(prev_load_hdr_i.nvec),
        .op_valid_o  (seq_valid[s]),
        .op_o        (seq_op[s]),
        .take_i      (seq_take[s]),
        .done_o      (seq_done[s])
    );
  end

  // An operation is ready when every word it reads carries its pass's tag; the check is made
  // once per bank slot outside the stage (vtm_qr_bank_rd).
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      rdy_valid_o[s] = (state_q[s] == SLOT_ACTIVE) && seq_valid[s];
      seq_ready[s]   = rdy_valid_o[s] && rdy_ok_i[s];
    end
  end

  assign rdy_slot_o = rdy_slot_q;
  assign rdy_op_o   = seq_op;

  // Issue: the oldest tile (queue head) first, then the lowest slot.
  always_comb begin
    issue      = 1'b0;
    issue_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (seq_ready[s]) begin
        issue      = 1'b1;
        issue_slot = SlotW'(unsigned'(s));
      end
    end
    if (order_valid && seq_ready[order_head]) begin
      issue_slot = order_head;
    end
    issue = issue && proc_ready;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      seq_take[s] = issue && (issue_slot == SlotW'(s));
    end
    issue_op                 = seq_op[issue_slot];
    issue_op.slot            = '0;
    issue_op.slot[SlotW-1:0] = issue_slot;
  end

  assign issue_o = issue;

  // Hand-over of the oldest tile once it has issued everything and its data are complete.
  assign hand = order_valid && (state_q[order_head] == SLOT_ACTIVE) && seq_done[order_head]
                && !prev_busy_q[order_head] && next_load_ready_i;
  assign order_pop = hand;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_hand[s] = hand && (order_head == SlotW'(s));
      slot_wb[s] = proc_valid && (proc_slot == SlotW'(s));
      slot_done[s] = prev_done_valid_i && (state_q[s] != SLOT_FREE)
                     && (bslot_q[s] == prev_done_slot_i);
    end
  end

  // Slot state, bank slots and in-flight counts.
  logic [SLOTS-1:0][InflW-1:0] infl;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      infl[s] = inflight_q[s] + InflW'(seq_take[s]) - InflW'(slot_wb[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        state_q[s] <= SLOT_FREE;
      end
      bslot_q     <= '0;
      rdy_slot_q  <= '0;
      prev_busy_q <= '0;
      inflight_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        inflight_q[s] <= infl[s];
        if (slot_load[s]) begin
          state_q[s]     <= SLOT_ACTIVE;
          bslot_q[s]     <= prev_load_slot_i;
          rdy_slot_q[s]  <= BANK_SLOTS'(1'b1) << prev_load_slot_i;
          prev_busy_q[s] <= prev_load_busy_i;
        end else if (slot_done[s]) begin
          prev_busy_q[s] <= 1'b0;
        end
        if (slot_hand[s]) begin
          state_q[s] <= (infl[s] != '0) ? SLOT_DRAIN : SLOT_FREE;
        end else if ((state_q[s] == SLOT_DRAIN) && (infl[s] == '0)) begin
          state_q[s] <= SLOT_FREE;
        end
      end
    end
  end

  // Done pulse to the next stage: the last result of a drained tile written, or the hand-over
  // itself when nothing was in flight (then the load says so).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_done_valid_o <= 1'b0;
      next_done_slot_o  <= '0;
    end else begin
      next_done_valid_o <= 1'b0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if ((state_q[s] == SLOT_DRAIN) && (inflight_q[s] == InflW'(1'b1)) && slot_wb[s]) begin
          next_done_valid_o <= 1'b1;
          next_done_slot_o  <= bslot_q[s];
        end
      end
    end
  end

  assign next_load_valid_o = hand;
  assign next_load_slot_o  = bslot_q[order_head];
  // The next stage takes only the tile's sizes from the load (the output controller reads the
  // header from the bank itself), so only they are read here.
  always_comb begin
    next_load_hdr_o           = '0;
    next_load_hdr_o.params.nr = bank_meta_i[bslot_q[order_head]].hdr.params.nr;
    next_load_hdr_o.params.nt = bank_meta_i[bslot_q[order_head]].hdr.params.nt;
    next_load_hdr_o.nvec      = bank_meta_i[bslot_q[order_head]].hdr.nvec;
  end
  assign next_load_busy_o = (inflight_q[order_head] - InflW'(slot_wb[order_head])) != '0;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      busy_o[s] = (state_q[s] != SLOT_FREE);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Operand multiplexer bank: the column the read port of the issuing tile's bank slot presents
  // (the column of the issuing operation, vtm_qr_bank_rd); IM operations take (Re, Im) of their
  // row, RE operations one part of rows row .. row + Lanes - 1.
  // ---------------------------------------------------------------------------------------------
  vtm_qr_w_t [3:0] opnd;

  assign rd_data = rd_col_i[bslot_q[issue_slot]];

  always_comb begin
    opnd = '0;
    if (issue_op.kind == QR_OP_IM) begin
      opnd[0] = rd_data[issue_op.row].re;
      opnd[1] = rd_data[issue_op.row].im;
    end else begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        opnd[k] = issue_op.part ? rd_data[issue_op.row + QR_ROW_W'(k)].im
                                : rd_data[issue_op.row + QR_ROW_W'(k)].re;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CORDIC processor.
  // ---------------------------------------------------------------------------------------------
  if (STAGE == QR_S2) begin : gen_proc4d
    assign proc_ready = 1'b1;
    vtm_qr_proc4d #(
        .SLOTS(SLOTS)
    ) u_proc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (issue),
        .in_op_i    (issue_op),
        .in_x_i     (opnd),
        .out_valid_o(proc_valid),
        .out_op_o   (proc_op),
        .out_x_o    (proc_x),
        .out_dir_o  (proc_dir)
    );
  end else if (STAGE == QR_S3) begin : gen_proc3d
    vtm_qr_w_t [2:0] x3;
    vtm_qr_proc3d #(
        .SLOTS(SLOTS)
    ) u_proc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (issue),
        .in_ready_o (proc_ready),
        .in_op_i    (issue_op),
        .in_x_i     (opnd[2:0]),
        .out_valid_o(proc_valid),
        .out_op_o   (proc_op),
        .out_x_o    (x3),
        .out_dir_o  (proc_dir)
    );
    assign proc_x[2:0] = x3;
    assign proc_x[3]   = '0;
  end else begin : gen_proc2d
    assign proc_ready = 1'b1;
    vtm_qr_proc2d #(
        .SLOTS(SLOTS)
    ) u_proc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (issue),
        .in_op_i    (issue_op),
        .in_x_i     (opnd[0]),
        .in_y_i     (opnd[1]),
        .out_valid_o(proc_valid),
        .out_op_o   (proc_op),
        .out_x_o    (proc_x[0]),
        .out_y_o    (proc_x[1]),
        .out_dir_o  (proc_dir)
    );
    assign proc_x[3:2] = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Write-back: the result column, in place into the tile's bank slot (also after the tile has
  // been handed over: the stage slot keeps the bank slot until its last result is written).
  // ---------------------------------------------------------------------------------------------
  assign proc_slot = proc_op.slot[SlotW-1:0];

  always_comb begin
    wb          = '0;
    wb.valid    = proc_valid;
    wb.slot     = bslot_q[proc_slot];
    wb.col      = proc_op.col;
    wb.tag      = proc_op.pass + 1'b1;
    wb.rec_we   = proc_op.vec;
    wb.rec_pass = proc_op.pass;
    wb.rec_row  = proc_op.row;
    wb.rec_dir  = proc_dir;
    if (proc_op.kind == QR_OP_IM) begin
      wb.we[proc_op.row]      = 2'b11;
      wb.data[proc_op.row].re = proc_x[0];
      wb.data[proc_op.row].im = proc_x[1];
    end else begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        wb.we[proc_op.row+QR_ROW_W'(k)][proc_op.part] = 1'b1;
        if (proc_op.part) begin
          wb.data[proc_op.row+QR_ROW_W'(k)].im = proc_x[k];
        end else begin
          wb.data[proc_op.row+QR_ROW_W'(k)].re = proc_x[k];
        end
      end
    end
  end

  assign bank_wr_o = wb;

  // The sequencer takes only the sizes of the header; the order queue cannot refuse a load (as
  // many entries as slots; the checker asserts it).
  logic unused_signals;
  assign unused_signals = ^{unused_order_count, proc_op.set, proc_op.coarse, proc_op.slot, opnd,
                            order_in_ready, prev_load_hdr_i};

endmodule
