// vtm_tile_buf: tile store in front of one QR engine and its rotation replay.
// Function: SLOTS tile slots in rows of AXI_DW/32 complex elements, kept in masked 1R1W RAMs
//   (even and odd rows of all slots; one copy per read path). Read-data beats (any order,
//   interleaved across slots, any lane alignment) are written into their slot; each slot counts
//   its elements against its tile command and ORs the beats' error flags. Complete slots start
//   in command order per kind: TILE_H tiles into the QR engine, one complex element per cycle in
//   the QR input schedule (H row i, then element i of each y vector); TILE_Y tiles to the
//   rotation replay, one whole y vector per transfer, each after every older TILE_H tile has
//   started. The paths read different slots (own RAM copies), so a TILE_Y tile drains while an
//   older TILE_H tile streams, and a TILE_H tile starts while older TILE_Y tiles wait for their
//   record. Each released slot is reported with its index.
// Latency: from the cycle a slot's last beat is presented to tb_qr_valid_o of its first element,
//   6 cycles when the QR path is idle; elements then flow at one per cycle. To tb_rep_valid_o of
//   a TILE_Y tile's first vector, 6 cycles when the replay path is idle; then one per cycle.
// Handshakes: jm_tb_cmd valid/ready; rd_tb beats always accepted; tb_qr and tb_rep valid/ready
//   with the payload held while valid && !ready; tb_jm_slot_free_o single-cycle pulse with
//   tb_jm_slot_free_slot_o, one per cycle (a second release in a cycle is reported next cycle).
module vtm_tile_buf
  import vtm_pkg::*;
#(
    parameter int unsigned AXI_DW = 128,
    parameter int unsigned SLOTS  = 12
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Tile commands from the job manager, in slot order
    input  logic                          jm_tb_cmd_valid_i,
    output logic                          jm_tb_cmd_ready_o,
    input  vtm_tile_cmd_t                 jm_tb_cmd_i,
    // Read-data beats from the read DMA, always accepted
    input  logic                          rd_tb_valid_i,
    input  vtm_tb_beat_t                  rd_tb_beat_i,
    input  logic          [   AXI_DW-1:0] rd_tb_data_i,
    // Slot free report to the job manager: pulse and index of a released slot
    output logic                          tb_jm_slot_free_o,
    output logic          [TB_SLOT_W-1:0] tb_jm_slot_free_slot_o,
    // Elements to the QR engine, one complex number per transfer
    output logic                          tb_qr_valid_o,
    input  logic                          tb_qr_ready_i,
    output vtm_qr_in_t                    tb_qr_data_o,
    // y vectors of TILE_Y tiles to the rotation replay, one whole vector per transfer
    output logic                          tb_rep_valid_o,
    input  logic                          tb_rep_ready_i,
    output vtm_rep_in_t                   tb_rep_data_o
);

  localparam int unsigned Lanes = AXI_DW / 32;
  localparam int unsigned LaneW = (Lanes > 1) ? unsigned'($clog2(Lanes)) : 1;
  localparam int unsigned BankDepth = TB_SLOT_ELEMS / Lanes;
  localparam int unsigned BankAw = unsigned'($clog2(BankDepth));
  localparam int unsigned FillCntW = unsigned'($clog2(Lanes + 1));
  // Output queue: three entries cover the read issued last cycle (in the RAM), the one being
  // pushed and the head, so reads issue every cycle while the QR engine takes every cycle.
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned SlotIdxW = $clog2(SLOTS);
  // Row RAMs: word {slot index, row / 2}, one element per lane.
  localparam int unsigned SampleW = $bits(vtm_sample_t);
  localparam int unsigned RowW = Lanes * SampleW;
  localparam int unsigned RowAw = SlotIdxW + BankAw - 1;
  localparam int unsigned RowDepth = 1 << RowAw;

  if ((AXI_DW != 64) && (AXI_DW != 128)) begin : gen_dw_check
    $error("vtm_tile_buf: AXI_DW must be 64 or 128");
  end
  if ((SLOTS < 2) || (SLOTS > TB_SLOTS_MAX)) begin : gen_slots_check
    $error("vtm_tile_buf: SLOTS must be 2..TB_SLOTS_MAX");
  end
  if ((BankDepth < 4) || ((BankDepth & (BankDepth - 1)) != 0)) begin : gen_bank_check
    $error("vtm_tile_buf: the rows per slot must be a power of two, at least 4");
  end

  typedef vtm_sample_t [Lanes-1:0] vtm_tb_row_t;

  typedef struct packed {
    logic [TB_SLOT_W-1:0] slot;
    vtm_sample_t sample;
    logic                 first;
    logic                 last;
  } vtm_tb_out_t;

  // Write side.
  logic          [    SLOTS-1:0][ Lanes-1:0] wr_bank_we;
  logic          [    Lanes-1:0][BankAw-1:0] wr_bank_addr;
  vtm_sample_t   [    Lanes-1:0]             wr_bank_data;
  logic                                      wr_fill_valid;
  logic          [TB_SLOT_W-1:0]             wr_fill_slot;
  logic          [ FillCntW-1:0]             wr_fill_count;
  logic                                      wr_fill_err;
  // Write register: the beat's fill report and data one cycle on, beside the RAM writes.
  logic                                      fill_valid_q;
  logic          [TB_SLOT_W-1:0]             fill_slot_q;
  logic          [ FillCntW-1:0]             fill_count_q;
  logic                                      fill_err_q;
  vtm_sample_t   [    Lanes-1:0]             wr_data_q;
  // Slot state and read schedule.
  logic                                      slot_h_valid;
  logic          [TB_SLOT_W-1:0]             slot_h_slot;
  logic                                      slot_h_complete;
  logic                                      slot_y_valid;
  logic          [TB_SLOT_W-1:0]             slot_y_slot;
  logic                                      slot_y_complete;
  logic                                      slot_sched_ready;
  logic                                      slot_rep_start;
  vtm_tile_hdr_t [    SLOTS-1:0]             slot_hdr;
  logic          [    SLOTS-1:0]             slot_err;
  logic                                      rd_issue_ok;
  logic                                      rd_req_valid;
  logic          [TB_SLOT_W-1:0]             rd_req_slot;
  logic          [TB_ELEM_W-1:0]             rd_req_elem;
  logic                                      rd_req_first;
  logic                                      rd_req_last;
  // RAM read stage.
  logic                                      rd_valid_q;
  logic          [TB_SLOT_W-1:0]             rd_slot_q;
  logic                                      rd_par_q;
  logic          [    LaneW-1:0]             rd_bank_q;
  logic                                      rd_first_q;
  logic                                      rd_last_q;
  vtm_sample_t   [          1:0][ Lanes-1:0] qr_row_rdata;
  vtm_sample_t   [          1:0][ Lanes-1:0] rep_row_rdata;
  // Replay read path.
  logic          [TB_SLOT_W-1:0]             rep_rd_slot;
  logic          [    Lanes-1:0]             rep_rd_re;
  logic          [    Lanes-1:0][BankAw-1:0] rep_rd_addr;
  logic          [    Lanes-1:0]             rep_rd_par_q;
  vtm_sample_t   [    Lanes-1:0]             rep_rd_data;
  logic          [     YT_W-1:0]             rep_out_vec;
  logic                                      rep_out_last;
  vtm_sample_t   [   NR_MAX-1:0]             rep_out_y;
  logic                                      rep_release;
  logic          [TB_SLOT_W-1:0]             rep_release_slot;
  vtm_tb_out_t                               out_push_data;
  logic                                      unused_out_in_ready;
  vtm_tb_out_t                               out_head;
  logic          [OutCountW-1:0]             out_count;
  logic                                      out_pop;

  vtm_tb_beat_wr #(
      .AXI_DW(AXI_DW),
      .SLOTS (SLOTS)
  ) u_beat_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_tb_valid_i  (rd_tb_valid_i),
      .rd_tb_beat_i   (rd_tb_beat_i),
      .rd_tb_data_i   (rd_tb_data_i),
      .wr_bank_we_o   (wr_bank_we),
      .wr_bank_addr_o (wr_bank_addr),
      .wr_bank_data_o (wr_bank_data),
      .wr_fill_valid_o(wr_fill_valid),
      .wr_fill_slot_o (wr_fill_slot),
      .wr_fill_count_o(wr_fill_count),
      .wr_fill_err_o  (wr_fill_err)
  );

  // Write register. The RAMs' write pins (enable, mask, address, data) come straight from flops
  // (each lane's mask flop drives 32 pins of each of the two RAM copies; a separate flop per copy
  // would be merged by synthesis), and the slot counts the beat in
  // the cycle its elements are written, as without the register: a slot is complete only once
  // every element is in the RAMs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= wr_fill_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fill_valid) begin
      fill_slot_q  <= wr_fill_slot;
      fill_count_q <= wr_fill_count;
      fill_err_q   <= wr_fill_err;
      wr_data_q    <= wr_bank_data;
    end
  end

  vtm_tb_slot_ctrl #(
      .SLOTS     (SLOTS),
      .FILL_CNT_W(FillCntW)
  ) u_slot_ctrl (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .jm_tb_cmd_valid_i      (jm_tb_cmd_valid_i),
      .jm_tb_cmd_ready_o      (jm_tb_cmd_ready_o),
      .jm_tb_cmd_i            (jm_tb_cmd_i),
      .wr_fill_valid_i        (fill_valid_q),
      .wr_fill_slot_i         (fill_slot_q),
      .wr_fill_count_i        (fill_count_q),
      .wr_fill_err_i          (fill_err_q),
      .slot_h_valid_o         (slot_h_valid),
      .slot_h_pop_i           (slot_sched_ready),
      .slot_h_slot_o          (slot_h_slot),
      .slot_h_complete_o      (slot_h_complete),
      .slot_y_valid_o         (slot_y_valid),
      .slot_y_pop_i           (slot_rep_start),
      .slot_y_slot_o          (slot_y_slot),
      .slot_y_complete_o      (slot_y_complete),
      .slot_hdr_o             (slot_hdr),
      .slot_err_o             (slot_err),
      .qr_slot_release_i      (out_pop & out_head.last),
      .qr_slot_release_slot_i (out_head.slot),
      .rep_slot_release_i     (rep_release),
      .rep_slot_release_slot_i(rep_release_slot),
      .tb_jm_slot_free_o      (tb_jm_slot_free_o),
      .tb_jm_slot_free_slot_o (tb_jm_slot_free_slot_o)
  );

  vtm_tb_rd_sched u_rd_sched (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .slot_sched_valid_i   (slot_h_valid),
      .slot_sched_ready_o   (slot_sched_ready),
      .slot_sched_slot_i    (slot_h_slot),
      .slot_sched_complete_i(slot_h_complete),
      .slot_sched_nt_i      (slot_hdr[slot_h_slot[SlotIdxW-1:0]].params.nt),
      .slot_sched_nr_i      (slot_hdr[slot_h_slot[SlotIdxW-1:0]].params.nr),
      .slot_sched_nvec_i    (slot_hdr[slot_h_slot[SlotIdxW-1:0]].nvec),
      .rd_issue_ok_i        (rd_issue_ok),
      .rd_req_valid_o       (rd_req_valid),
      .rd_req_slot_o        (rd_req_slot),
      .rd_req_elem_o        (rd_req_elem),
      .rd_req_first_o       (rd_req_first),
      .rd_req_last_o        (rd_req_last)
  );

  vtm_tb_rep_rd #(
      .LANES  (Lanes),
      .BANK_AW(BankAw)
  ) u_rep_rd (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slot_rep_valid_i   (slot_y_valid),
      .slot_rep_start_o   (slot_rep_start),
      .slot_rep_slot_i    (slot_y_slot),
      .slot_rep_complete_i(slot_y_complete),
      .slot_rep_nr_i      (slot_hdr[slot_y_slot[SlotIdxW-1:0]].params.nr),
      .slot_rep_nvec_i    (slot_hdr[slot_y_slot[SlotIdxW-1:0]].nvec),
      .rep_rd_slot_o      (rep_rd_slot),
      .rep_rd_re_o        (rep_rd_re),
      .rep_rd_addr_o      (rep_rd_addr),
      .rep_rd_data_i      (rep_rd_data),
      .rep_out_valid_o    (tb_rep_valid_o),
      .rep_out_ready_i    (tb_rep_ready_i),
      .rep_out_vec_o      (rep_out_vec),
      .rep_out_last_o     (rep_out_last),
      .rep_out_y_o        (rep_out_y),
      .rep_release_o      (rep_release),
      .rep_release_slot_o (rep_release_slot)
  );

  // Element store: row r of a slot holds its elements r*Lanes .. r*Lanes+Lanes-1, lane b the
  // element of bank b. The even rows of all slots are one RAM, the odd rows another, word
  // {slot, r / 2}, each lane its own bits of the write mask. A beat's lanes fall into two
  // consecutive rows (one of each parity, or one row when aligned), so each RAM takes one
  // masked write per beat. The QR read path and the replay read path each have their own copy
  // of the two RAMs, written together, so the three accesses never meet at a port. A slot is
  // never written while it drains (its command and credit are still held), so no read meets
  // the write of its own word (the checker asserts it). Each RAM has a word for every value of
  // {slot index, r / 2}, also for slot indices at and above SLOTS, which no command names: an
  // access before reset (control flops undefined) stays inside the RAM, and the macro is the
  // same (64 words at SLOTS = 12).
  for (genvar p = 0; p < 2; p++) begin : gen_par
    localparam logic Par = (p == 1);  // the parity of this RAM's rows
    logic [ Lanes-1:0] par_lane_we;
    logic [BankAw-2:0] par_wr_pair;
    logic [BankAw-1:0] par_rep_row;
    logic              par_qr_re;
    logic              par_rep_re;
    logic [ RowAw-1:0] par_waddr;
    logic [ RowAw-1:0] par_qr_raddr;
    logic [ RowAw-1:0] par_rep_raddr;
    logic              par_we;
    // Write register of this parity, shared by both RAM copies.
    logic              par_we_q;
    logic [ Lanes-1:0] par_lane_q;
    logic [ RowAw-1:0] par_waddr_q;
    logic [  RowW-1:0] par_wmask;
    logic [  RowW-1:0] par_qr_rdata;
    logic [  RowW-1:0] par_rep_rdata;
    // Lane b is written into this RAM when its row has this parity.
    always_comb begin
      for (int unsigned b = 0; b < Lanes; b++) begin
        logic lane_we;
        lane_we = 1'b0;
        for (int unsigned s = 0; s < SLOTS; s++) begin
          lane_we = lane_we | wr_bank_we[s][b];
        end
        par_lane_we[b] = lane_we && (wr_bank_addr[b][0] == Par);
      end
    end
    assign par_we = (par_lane_we != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        par_we_q <= 1'b0;
      end else begin
        par_we_q <= par_we;
      end
    end

    always_ff @(posedge clk_i) begin
      if (par_we) begin
        par_lane_q  <= par_lane_we;
        par_waddr_q <= par_waddr;
      end
    end

    // Each lane's write-enable bit repeated over its sample's bits.
    always_comb begin
      for (int unsigned b = 0; b < Lanes; b++) begin
        par_wmask[b*SampleW+:SampleW] = {SampleW{par_lane_q[b]}};
      end
    end
    // The last lane is always at the beat's first row, lane 0 at that row or the next: the row
    // of this parity is one of the two (the same for the replay read's lanes).
    assign par_wr_pair = (wr_bank_addr[Lanes-1][0] == Par) ? wr_bank_addr[Lanes-1][BankAw-1:1]
                                                             : wr_bank_addr[0][BankAw-1:1];
    assign par_rep_row = (rep_rd_addr[Lanes-1][0] == Par) ? rep_rd_addr[Lanes-1] : rep_rd_addr[0];
    assign par_waddr = {wr_fill_slot[SlotIdxW-1:0], par_wr_pair};
    assign par_qr_re = rd_req_valid && (rd_req_elem[LaneW] == Par);
    assign par_qr_raddr = {rd_req_slot[SlotIdxW-1:0], rd_req_elem[LaneW+1+:BankAw-1]};
    assign par_rep_re = (rep_rd_re != '0) && (par_rep_row[0] == Par);
    assign par_rep_raddr = {rep_rd_slot[SlotIdxW-1:0], par_rep_row[BankAw-1:1]};

    vtm_ram_1r1w_wm #(
        .WIDTH(RowW),
        .DEPTH(RowDepth)
    ) u_qr_row (
        .clk_i  (clk_i),
        .we_i   (par_we_q),
        .waddr_i(par_waddr_q),
        .wmask_i(par_wmask),
        .wdata_i(RowW'(wr_data_q)),
        .re_i   (par_qr_re),
        .raddr_i(par_qr_raddr),
        .rdata_o(par_qr_rdata)
    );

    vtm_ram_1r1w_wm #(
        .WIDTH(RowW),
        .DEPTH(RowDepth)
    ) u_rep_row (
        .clk_i  (clk_i),
        .we_i   (par_we_q),
        .waddr_i(par_waddr_q),
        .wmask_i(par_wmask),
        .wdata_i(RowW'(wr_data_q)),
        .re_i   (par_rep_re),
        .raddr_i(par_rep_raddr),
        .rdata_o(par_rep_rdata)
    );

    assign qr_row_rdata[p]  = vtm_tb_row_t'(par_qr_rdata);
    assign rep_row_rdata[p] = vtm_tb_row_t'(par_rep_rdata);
  end

  // Replay read data: lane b from the RAM of its row's parity, read in the previous cycle. The
  // header and error flag of the vector at the replay output come from its slot
  // (rep_release_slot names it).
  always_ff @(posedge clk_i) begin
    if (rep_rd_re != '0) begin
      for (int unsigned b = 0; b < Lanes; b++) begin
        rep_rd_par_q[b] <= rep_rd_addr[b][0];
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < Lanes; b++) begin
      rep_rd_data[b] = rep_row_rdata[rep_rd_par_q[b]][b];
    end
  end

  // RAM read stage: which bank answers, and the element's schedule flags.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_req_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_valid) begin
      rd_slot_q  <= rd_req_slot;
      rd_par_q   <= rd_req_elem[LaneW];
      rd_bank_q  <= rd_req_elem[LaneW-1:0];
      rd_first_q <= rd_req_first;
      rd_last_q  <= rd_req_last;
    end
  end

  always_comb begin
    out_push_data.slot   = rd_slot_q;
    out_push_data.sample = qr_row_rdata[rd_par_q][rd_bank_q];
    out_push_data.first  = rd_first_q;
    out_push_data.last   = rd_last_q;
  end

  // A read issues only when the output queue has room for it and the read before it, so the
  // queue always takes the pushed element (the checker asserts its in_ready_o on every push).
  assign rd_issue_ok = (out_count + OutCountW'(rd_valid_q)) < OutCountW'(OutDepth);

  vtm_fifo #(
      .WIDTH($bits(vtm_tb_out_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_valid_q),
      .in_ready_o (unused_out_in_ready),
      .in_data_i  (out_push_data),
      .out_valid_o(tb_qr_valid_o),
      .out_ready_i(tb_qr_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign out_pop = tb_qr_valid_o & tb_qr_ready_i;

  // The header and error flag come from the slot registers, which hold until the slot is
  // released by its last element; they are therefore stable while an element waits.
  always_comb begin
    tb_qr_data_o.hdr    = slot_hdr[out_head.slot[SlotIdxW-1:0]];
    tb_qr_data_o.sample = out_head.sample;
    tb_qr_data_o.first  = out_head.first;
    tb_qr_data_o.last   = out_head.last;
    tb_qr_data_o.err    = slot_err[out_head.slot[SlotIdxW-1:0]];
  end

  always_comb begin
    tb_rep_data_o.hdr  = slot_hdr[rep_release_slot[SlotIdxW-1:0]];
    tb_rep_data_o.vec  = rep_out_vec;
    tb_rep_data_o.last = rep_out_last;
    tb_rep_data_o.err  = slot_err[rep_release_slot[SlotIdxW-1:0]];
    tb_rep_data_o.y    = rep_out_y;
  end

endmodule
