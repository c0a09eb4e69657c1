// vtm_qr_stage: one compute stage of the QR engine (S2, S3 or S4): register bank, stage
//   controller, operand multiplexer bank and CORDIC processor (the thesis, section 5.5).
// Function: holds up to SLOTS tiles. A tile arrives as a whole-slot load from the previous
//   stage, possibly with that stage's operations still in flight (their results are forwarded
//   into the slot, and the previous stage signals when the last one has arrived). Each slot's
//   sequencer presents the stage's operations for its tile in order; an operation issues when
//   every word it reads carries the tag of its pass; the oldest tile goes first, one operation
//   per cycle. The operand multiplexers route one column of the bank to the processor lanes;
//   results are written back in place and tagged with pass + 1. When a tile has issued all its
//   operations and the previous stage has finished with it, it is handed to the next stage in
//   arrival order (whole-slot copy); results still in this stage's processor are then
//   forwarded to the next stage's slot, which is told when the last one has arrived.
// Latency: operation issue to write-back is the processor latency (S2 28, S3 21, S4 12 cycles);
//   hand-over 1 cycle.
// Handshakes: load (next_load_ready_i / next_load_slot_i then load_valid) and the done pulses
//   between neighbouring stages; no interface stalls a processor.
module vtm_qr_stage
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter vtm_qr_stage_e STAGE      = QR_S4,
    parameter int unsigned   SLOTS      = 2,
    parameter int unsigned   NEXT_SLOTS = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // From the previous stage: slot offer, load, forwarded writes, done pulse
    output logic                         prev_load_ready_o,
    output logic         [QR_SLOT_W-1:0] prev_load_slot_o,
    input  logic                         prev_load_valid_i,
    input  vtm_qr_mat_t                  prev_load_mat_i,
    input  vtm_qr_tags_t                 prev_load_tags_i,
    input  vtm_qr_meta_t                 prev_load_meta_i,
    input  logic                         prev_load_busy_i,
    input  vtm_qr_wr_t                   prev_fwd_i,
    input  logic                         prev_done_valid_i,
    input  logic         [QR_SLOT_W-1:0] prev_done_slot_i,
    // To the next stage
    input  logic                         next_load_ready_i,
    input  logic         [QR_SLOT_W-1:0] next_load_slot_i,
    output logic                         next_load_valid_o,
    output vtm_qr_mat_t                  next_load_mat_o,
    output vtm_qr_tags_t                 next_load_tags_o,
    output vtm_qr_meta_t                 next_load_meta_o,
    output logic                         next_load_busy_o,
    output vtm_qr_wr_t                   next_fwd_o,
    output logic                         next_done_valid_o,
    output logic         [QR_SLOT_W-1:0] next_done_slot_o,
    // Status: slots holding a tile
    output logic         [    SLOTS-1:0] busy_o
);

  localparam int unsigned SlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned Lanes = (STAGE == QR_S2) ? 4 : ((STAGE == QR_S3) ? 3 : 2);
  localparam int unsigned InflW = 6;

  if ((STAGE == QR_S1) || (SLOTS > QR_SLOT_MAX) || (NEXT_SLOTS > QR_SLOT_MAX)) begin : gen_check
    $error("vtm_qr_stage: STAGE must be S2, S3 or S4 and SLOTS at most QR_SLOT_MAX");
  end

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_ACTIVE = 2'd1,  // operations to issue, or waiting for the hand-over
    SLOT_DRAIN  = 2'd2   // handed over; results still in the processor are forwarded
  } vtm_qr_slot_e;

  // ---------------------------------------------------------------------------------------------
  // Register bank.
  // ---------------------------------------------------------------------------------------------
  vtm_qr_wr_t                                     wr_own;
  logic         [   SlotW-1:0]                    rd_slot;
  logic         [   SlotW-1:0]                    free_slot;  // lowest free slot
  logic         [QR_COL_W-1:0]                    rd_col;
  vtm_qr_cw_t   [  NR_MAX-1:0]                    rd_data;
  logic         [  NR_MAX-1:0][1:0][QR_TAG_W-1:0] rd_tags;
  vtm_qr_mat_t  [   SLOTS-1:0]                    bank_mat;
  vtm_qr_tags_t [   SLOTS-1:0]                    bank_tags;
  vtm_qr_meta_t [   SLOTS-1:0]                    bank_meta;
  vtm_qr_wr_t                                     fwd_in;

  // Slot numbers narrowed to this stage's slots (the high bits are zero by construction).
  logic         [   SlotW-1:0]                    fwd_in_slot;
  logic         [   SlotW-1:0]                    proc_slot;
  logic         [   SlotW-1:0]                    prev_done_slot;

  assign fwd_in_slot    = prev_fwd_i.slot[SlotW-1:0];
  assign prev_done_slot = prev_done_slot_i[SlotW-1:0];

  always_comb begin
    fwd_in                 = prev_fwd_i;
    fwd_in.slot            = '0;
    fwd_in.slot[SlotW-1:0] = fwd_in_slot;
  end

  vtm_qr_bank #(
      .SLOTS(SLOTS)
  ) u_bank (
      .clk_i       (clk_i),
      .load_valid_i(prev_load_valid_i),
      .load_slot_i (free_slot),
      .load_mat_i  (prev_load_mat_i),
      .load_tags_i (prev_load_tags_i),
      .load_meta_i (prev_load_meta_i),
      .wr_own_i    (wr_own),
      .wr_fwd_i    (fwd_in),
      .rd_slot_i   (rd_slot),
      .rd_col_i    (rd_col),
      .rd_data_o   (rd_data),
      .rd_tags_o   (rd_tags),
      .mat_o       (bank_mat),
      .tags_o      (bank_tags),
      .meta_o      (bank_meta)
  );

  // ---------------------------------------------------------------------------------------------
  // Stage controller: slot states, sequencers, issue arbitration, hand-over.
  // ---------------------------------------------------------------------------------------------
  vtm_qr_slot_e   [          SLOTS-1:0]                state_q;
  logic           [          SLOTS-1:0]                prev_busy_q;
  logic           [          SLOTS-1:0][    InflW-1:0] inflight_q;
  logic           [          SLOTS-1:0][QR_SLOT_W-1:0] fwd_slot_q;
  logic           [          SLOTS-1:0]                seq_valid;
  vtm_qr_op_t     [          SLOTS-1:0]                seq_op;
  logic           [          SLOTS-1:0]                seq_done;
  logic           [          SLOTS-1:0]                seq_ready;
  logic           [          SLOTS-1:0]                seq_take;
  logic           [          SLOTS-1:0]                slot_load;
  logic           [          SLOTS-1:0]                slot_wb;
  logic           [          SLOTS-1:0]                slot_hand;
  logic                                                order_valid;
  logic           [          SlotW-1:0]                order_head;
  logic                                                order_pop;
  logic                                                unused_order_ready;
  logic           [$clog2(SLOTS+1)-1:0]                unused_order_count;
  logic                                                free_any;
  logic                                                issue;
  logic           [          SlotW-1:0]                issue_slot;
  vtm_qr_op_t                                          issue_op;
  logic                                                hand;
  logic                                                proc_valid;
  vtm_qr_op_t                                          proc_op;
  vtm_qr_w_t      [                3:0]                proc_x;
  vtm_qr_re_dir_t                                      proc_dir;
  vtm_qr_wr_t                                          wb;
  logic                                                wb_fwd;

  // Lowest free slot, offered to the previous stage.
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
    prev_load_slot_o            = '0;
    prev_load_slot_o[SlotW-1:0] = free_slot;
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_load[s] = prev_load_valid_i && (free_slot == SlotW'(s));
    end
  end

  // Slots in arrival order: the head is the next to hand over.
  vtm_fifo #(
      .WIDTH(SlotW),
      .DEPTH(SLOTS)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prev_load_valid_i),
      .in_ready_o (unused_order_ready),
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
        .start_nr_i  (prev_load_meta_i.hdr.params.nr),
        .start_nt_i  (prev_load_meta_i.hdr.params.nt),
        .start_nvec_i(prev_load_meta_i.hdr.nvec),
        .op_valid_o  (seq_valid[s]),
        .op_o        (seq_op[s]),
        .take_i      (seq_take[s]),
        .done_o      (seq_done[s])
    );
  end

  // An operation is ready when every word it reads carries its pass's tag.
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      logic [  NR_MAX-1:0][1:0][QR_TAG_W-1:0] col_tags;
      logic [QR_TAG_W-1:0]                    want;
      logic                                   ok;
      col_tags = bank_tags[s][seq_op[s].col];
      want     = QR_TAG_W'(seq_op[s].pass);
      ok       = 1'b1;
      if (seq_op[s].kind == QR_OP_IM) begin
        ok = (col_tags[seq_op[s].row][0] == want) && (col_tags[seq_op[s].row][1] == want);
      end else begin
        for (int unsigned k = 0; k < Lanes; k++) begin
          if (col_tags[seq_op[s].row+QR_ROW_W'(k)][seq_op[s].part] != want) begin
            ok = 1'b0;
          end
        end
      end
      seq_ready[s] = (state_q[s] == SLOT_ACTIVE) && seq_valid[s] && ok;
    end
  end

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
    for (int unsigned s = 0; s < SLOTS; s++) begin
      seq_take[s] = issue && (issue_slot == SlotW'(s));
    end
    issue_op                 = seq_op[issue_slot];
    issue_op.slot            = '0;
    issue_op.slot[SlotW-1:0] = issue_slot;
  end

  assign rd_slot = issue_slot;
  assign rd_col = issue_op.col;

  // Hand-over of the oldest tile once it has issued everything and its data are complete.
  assign hand = order_valid && (state_q[order_head] == SLOT_ACTIVE) && seq_done[order_head]
                && !prev_busy_q[order_head] && next_load_ready_i;
  assign order_pop = hand;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_hand[s] = hand && (order_head == SlotW'(s));
      slot_wb[s]   = proc_valid && (proc_slot == SlotW'(s));
    end
  end

  // Slot state, in-flight counts and forwarding targets.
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
      prev_busy_q <= '0;
      inflight_q  <= '0;
      fwd_slot_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        inflight_q[s] <= infl[s];
        if (slot_load[s]) begin
          state_q[s]     <= SLOT_ACTIVE;
          prev_busy_q[s] <= prev_load_busy_i;
        end else if (prev_done_valid_i && (prev_done_slot == SlotW'(s))) begin
          prev_busy_q[s] <= 1'b0;
        end
        if (slot_hand[s]) begin
          state_q[s]    <= (infl[s] != '0) ? SLOT_DRAIN : SLOT_FREE;
          fwd_slot_q[s] <= next_load_slot_i;
        end else if ((state_q[s] == SLOT_DRAIN) && (infl[s] == '0)) begin
          state_q[s] <= SLOT_FREE;
        end
      end
    end
  end

  // Done pulse to the next stage: the last forwarded result of a drained tile, or the
  // hand-over itself when nothing was in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_done_valid_o <= 1'b0;
      next_done_slot_o  <= '0;
    end else begin
      next_done_valid_o <= 1'b0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if ((state_q[s] == SLOT_DRAIN) && (inflight_q[s] == InflW'(1'b1)) && slot_wb[s]) begin
          next_done_valid_o <= 1'b1;
          next_done_slot_o  <= fwd_slot_q[s];
        end
      end
    end
  end

  assign next_load_valid_o = hand;
  assign next_load_mat_o   = bank_mat[order_head];
  assign next_load_tags_o  = bank_tags[order_head];
  assign next_load_meta_o  = bank_meta[order_head];
  assign next_load_busy_o  = (inflight_q[order_head] - InflW'(slot_wb[order_head])) != '0;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      busy_o[s] = (state_q[s] != SLOT_FREE);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Operand multiplexer bank: IM operations take (Re, Im) of their row; RE operations take one
  // part of rows row .. row + Lanes - 1.
  // ---------------------------------------------------------------------------------------------
  vtm_qr_w_t [3:0] opnd;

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
  // Write-back: the result column, to this bank or, for a handed-over tile, to the next stage.
  // ---------------------------------------------------------------------------------------------
  assign proc_slot = proc_op.slot[SlotW-1:0];

  always_comb begin
    wb          = '0;
    wb.valid    = proc_valid;
    wb.slot     = proc_op.slot;
    wb.col      = proc_op.col;
    wb.tag      = QR_TAG_W'(proc_op.pass) + 1'b1;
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

  assign wb_fwd = proc_valid && ((state_q[proc_slot] == SLOT_DRAIN) || slot_hand[proc_slot]);

  always_comb begin
    wr_own = wb;
    wr_own.valid = wb.valid && !wb_fwd;
    next_fwd_o = wb;
    next_fwd_o.valid = wb_fwd;
    next_fwd_o.slot = slot_hand[proc_slot] ? next_load_slot_i : fwd_slot_q[proc_slot];
  end

  logic unused_signals;
  assign unused_signals = ^{
    unused_order_ready, unused_order_count, rd_tags, proc_op.set, proc_op.coarse,
    prev_done_slot_i, prev_fwd_i.slot, proc_op.slot, opnd, NEXT_SLOTS
  };

endmodule
