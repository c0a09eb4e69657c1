// vtm_tile_buf: double-buffered tile store in front of one QR engine.
// Function: two tile slots (ping-pong), each in AXI_DW/32 single-port RAM banks of one complex
//   element. Read-data beats (any order, interleaved across slots, any lane alignment) are
//   written into their slot; each slot counts its elements against its tile command and ORs the
//   beats' error flags. Complete slots drain in command order into the QR engine, one complex
//   element per cycle in the QR input schedule (H row i, then element i of each y vector). A
//   slot credit pulse returns to the job manager when the tile's last element has been taken.
// Latency: from the cycle a slot's last beat is presented to tb_qr_valid_o of its first element,
//   5 cycles (beat register, bank write and fill count, schedule start, RAM read, output queue)
//   when the read port is idle; elements then flow at one per cycle.
// Handshakes: jm_tb_cmd valid/ready; rd_tb beats always accepted; tb_qr valid/ready with the
//   payload held while valid && !ready; tb_jm_slot_free_o single-cycle pulse.
module vtm_tile_buf
  import vtm_pkg::*;
#(
    parameter int unsigned AXI_DW = 128
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Tile commands from the job manager, in slot order
    input  logic                       jm_tb_cmd_valid_i,
    output logic                       jm_tb_cmd_ready_o,
    input  vtm_tile_cmd_t              jm_tb_cmd_i,
    // Read-data beats from the read DMA, always accepted
    input  logic                       rd_tb_valid_i,
    input  vtm_tb_beat_t               rd_tb_beat_i,
    input  logic          [AXI_DW-1:0] rd_tb_data_i,
    // Slot credit to the job manager: pulse when a slot has drained
    output logic                       tb_jm_slot_free_o,
    // Elements to the QR engine, one complex number per transfer
    output logic                       tb_qr_valid_o,
    input  logic                       tb_qr_ready_i,
    output vtm_qr_in_t                 tb_qr_data_o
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

  if ((AXI_DW != 64) && (AXI_DW != 128)) begin : gen_dw_check
    $error("vtm_tile_buf: AXI_DW must be 64 or 128");
  end
  if ((BankDepth < 2) || ((BankDepth & (BankDepth - 1)) != 0)) begin : gen_bank_check
    $error("vtm_tile_buf: the bank depth must be a power of two, at least 2");
  end

  typedef struct packed {
    logic                slot;
    vtm_sample_t sample;
    logic                first;
    logic                last;
  } vtm_tb_out_t;

  // Write side.
  logic          [ TB_SLOTS-1:0][ Lanes-1:0] wr_bank_we;
  logic          [    Lanes-1:0][BankAw-1:0] wr_bank_addr;
  vtm_sample_t   [    Lanes-1:0]             wr_bank_data;
  logic                                      wr_fill_valid;
  logic                                      wr_fill_slot;
  logic          [ FillCntW-1:0]             wr_fill_count;
  logic                                      wr_fill_err;
  // Slot state and read schedule.
  logic                                      slot_sched_valid;
  logic                                      slot_sched_ready;
  logic                                      slot_sched_slot;
  logic                                      slot_sched_complete;
  vtm_tile_hdr_t [ TB_SLOTS-1:0]             slot_hdr;
  logic          [ TB_SLOTS-1:0]             slot_err;
  logic                                      rd_issue_ok;
  logic                                      rd_req_valid;
  logic                                      rd_req_slot;
  logic          [TB_ELEM_W-1:0]             rd_req_elem;
  logic                                      rd_req_first;
  logic                                      rd_req_last;
  // RAM read stage.
  logic                                      rd_valid_q;
  logic                                      rd_slot_q;
  logic          [    LaneW-1:0]             rd_bank_q;
  logic                                      rd_first_q;
  logic                                      rd_last_q;
  vtm_sample_t   [ TB_SLOTS-1:0][ Lanes-1:0] bank_rdata;
  vtm_tb_out_t                               out_push_data;
  logic                                      unused_out_in_ready;
  vtm_tb_out_t                               out_head;
  logic          [OutCountW-1:0]             out_count;
  logic                                      out_pop;

  vtm_tb_beat_wr #(
      .AXI_DW(AXI_DW)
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

  vtm_tb_slot_ctrl #(
      .FILL_CNT_W(FillCntW)
  ) u_slot_ctrl (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .jm_tb_cmd_valid_i      (jm_tb_cmd_valid_i),
      .jm_tb_cmd_ready_o      (jm_tb_cmd_ready_o),
      .jm_tb_cmd_i            (jm_tb_cmd_i),
      .wr_fill_valid_i        (wr_fill_valid),
      .wr_fill_slot_i         (wr_fill_slot),
      .wr_fill_count_i        (wr_fill_count),
      .wr_fill_err_i          (wr_fill_err),
      .slot_sched_valid_o     (slot_sched_valid),
      .slot_sched_ready_i     (slot_sched_ready),
      .slot_sched_slot_o      (slot_sched_slot),
      .slot_sched_complete_o  (slot_sched_complete),
      .slot_hdr_o             (slot_hdr),
      .slot_err_o             (slot_err),
      .out_slot_release_i     (out_pop & out_head.last),
      .out_slot_release_slot_i(out_head.slot),
      .tb_jm_slot_free_o      (tb_jm_slot_free_o)
  );

  vtm_tb_rd_sched u_rd_sched (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .slot_sched_valid_i   (slot_sched_valid),
      .slot_sched_ready_o   (slot_sched_ready),
      .slot_sched_slot_i    (slot_sched_slot),
      .slot_sched_complete_i(slot_sched_complete),
      .slot_sched_nt_i      (slot_hdr[slot_sched_slot].params.nt),
      .slot_sched_nr_i      (slot_hdr[slot_sched_slot].params.nr),
      .slot_sched_nvec_i    (slot_hdr[slot_sched_slot].nvec),
      .rd_issue_ok_i        (rd_issue_ok),
      .rd_req_valid_o       (rd_req_valid),
      .rd_req_slot_o        (rd_req_slot),
      .rd_req_elem_o        (rd_req_elem),
      .rd_req_first_o       (rd_req_first),
      .rd_req_last_o        (rd_req_last)
  );

  // Element banks. A slot is never written while it drains (its command and credit are still
  // held), so the write and read requests of one bank never meet; the checker asserts it.
  for (genvar s = 0; s < TB_SLOTS; s++) begin : gen_slot
    for (genvar b = 0; b < Lanes; b++) begin : gen_bank
      logic              bank_re;
      logic [BankAw-1:0] bank_addr;
      assign bank_re = rd_req_valid && (int'(rd_req_slot) == s)
                       && (int'(rd_req_elem[LaneW-1:0]) == b);
      assign bank_addr = wr_bank_we[s][b] ? wr_bank_addr[b] : rd_req_elem[LaneW+:BankAw];
      vtm_ram_1p #(
          .WIDTH($bits(vtm_sample_t)),
          .DEPTH(BankDepth)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (wr_bank_we[s][b] | bank_re),
          .we_i   (wr_bank_we[s][b]),
          .addr_i (bank_addr),
          .wdata_i(wr_bank_data[b]),
          .rdata_o(bank_rdata[s][b])
      );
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
      rd_bank_q  <= rd_req_elem[LaneW-1:0];
      rd_first_q <= rd_req_first;
      rd_last_q  <= rd_req_last;
    end
  end

  always_comb begin
    out_push_data.slot   = rd_slot_q;
    out_push_data.sample = bank_rdata[rd_slot_q][rd_bank_q];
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
    tb_qr_data_o.hdr    = slot_hdr[out_head.slot];
    tb_qr_data_o.sample = out_head.sample;
    tb_qr_data_o.first  = out_head.first;
    tb_qr_data_o.last   = out_head.last;
    tb_qr_data_o.err    = slot_err[out_head.slot];
  end

endmodule
