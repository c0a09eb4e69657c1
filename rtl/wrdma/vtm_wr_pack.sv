// vtm_wr_pack: write DMA beat packer and burst former.
// Function: holds one aligned item and walks its beats, one per cycle, into the W buffer. The
//   first beat of a contiguous item merges with the partial beat left by the previous item; the
//   last beat of an item that ends inside a beat stays behind as the new partial beat. Beats of
//   consecutive contiguous items of one context form a burst; the burst closes (its record goes
//   to the burst table, which issues the AW) when
//     - it holds 16 beats, or its last beat is the last beat of a 4 KB page;
//     - the next item is not contiguous (gap, other context, status write);
//     - the item is a job's last vector or a status write (close after it);
//     - no item arrives for IDLE_CLOSE cycles (the open burst and its partial beat are flushed).
//   Each burst counts the vectors whose last byte it holds (per-beat counts, so a vector split
//   across a burst boundary is counted in the later burst).
// Latency: an item's first beat is written in the cycle after it is taken (one extra cycle when
//   an open burst has to be closed first).
// Throughput: max(1, beats completed) cycles per item: a 24-byte vector on a 16-byte bus takes
//   1.5 cycles on average.
// Handshakes: align_pack valid/ready; pack_wbuf_we_o write strobe (never when the buffer is
//   full); pack_tab_close_o strobe (never while tab_pack_full_i); tab_pack_wbuf_pop_i: one beat
//   left the buffer.
module vtm_wr_pack
  import vtm_pkg::*;
  import vtm_wr_pkg::*;
#(
    parameter int unsigned AXI_DW = 128,
    parameter int unsigned WBUF_DEPTH = 32,
    parameter int unsigned IDLE_CLOSE = 16,
    localparam int unsigned SpanBytes = ((AXI_DW / 8 - 1 + LLR_PER_VEC_MAX + AXI_DW / 8 - 1) /
        (AXI_DW / 8)) * (AXI_DW / 8),
    localparam int unsigned WbufAw = unsigned'($clog2(WBUF_DEPTH))
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Aligned items from the aligner
    input  logic                                align_pack_valid_i,
    output logic                                align_pack_ready_o,
    input  vtm_wr_item_t                        align_pack_item_i,
    input  logic          [    8*SpanBytes-1:0] align_pack_data_i,
    input  logic          [      SpanBytes-1:0] align_pack_mask_i,
    // W buffer write port ({strobes, data} per beat)
    output logic                                pack_wbuf_we_o,
    output logic          [         WbufAw-1:0] pack_wbuf_addr_o,
    output logic          [AXI_DW+AXI_DW/8-1:0] pack_wbuf_data_o,
    input  logic                                tab_pack_wbuf_pop_i,
    // Closed bursts to the burst table
    output logic                                pack_tab_close_o,
    output vtm_wr_burst_t                       pack_tab_burst_o,
    input  logic                                tab_pack_full_i
);

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned OffW = unsigned'($clog2(BeatBytes));
  localparam int unsigned BaddrW = AXI_AW - OffW;
  localparam int unsigned PageBeatW = unsigned'($clog2(AXI_4KB)) - OffW;
  localparam int unsigned CntW = unsigned'($clog2(AXI_BURST_MAX + 1));
  // Vectors ending in one beat: at most one per two bytes (the smallest vector).
  localparam int unsigned NendW = unsigned'($clog2(BeatBytes / 2 + 1));
  localparam int unsigned IdleW = unsigned'($clog2(IDLE_CLOSE + 1));
  localparam int unsigned WbufCntW = unsigned'($clog2(WBUF_DEPTH + 1));
  localparam logic [CntW-1:0] CntOne = 1;
  localparam logic [CntW-1:0] CntMax = CntW'(AXI_BURST_MAX);
  localparam logic [NendW-1:0] NendOne = 1;
  localparam logic [IdleW-1:0] IdleOne = 1;
  localparam logic [IdleW-1:0] IdleLast = IdleW'(IDLE_CLOSE - 1);
  localparam logic [WbufCntW-1:0] WbufCntOne = 1;
  localparam logic [WbufCntW-1:0] WbufFull = WbufCntW'(WBUF_DEPTH);
  localparam logic [WbufAw-1:0] WbufPtrOne = 1;
  localparam logic [WR_SPAN_CNT_W-1:0] NbOne = 1;
  localparam logic [BaddrW-1:0] BaddrOne = 1;

  if ((AXI_DW != 64) && (AXI_DW != 128)) begin : gen_dw_check
    $error("vtm_wr_pack: AXI_DW must be 64 or 128");
  end
  if ((WBUF_DEPTH < 2 * AXI_BURST_MAX) || ((WBUF_DEPTH & (WBUF_DEPTH - 1)) != 0)) begin
    : gen_wbuf_check
    $error("vtm_wr_pack: WBUF_DEPTH must be a power of two of at least two bursts");
  end
  if (IDLE_CLOSE < 2) begin : gen_idle_check
    $error("vtm_wr_pack: IDLE_CLOSE must be at least 2");
  end

  // Item being walked.
  logic                              v_valid_q;
  logic                              v_valid_d;
  logic          [  8*SpanBytes-1:0] v_data_q;
  logic          [    SpanBytes-1:0] v_mask_q;
  logic          [       BaddrW-1:0] v_baddr_q;
  logic          [WR_SPAN_CNT_W-1:0] v_nb_q;
  logic                              v_first_q;
  // The item's address and beat count are taken into v_baddr_q and v_nb_q at intake.
  // verilator lint_off UNUSEDSIGNAL
  vtm_wr_item_t                      v_item_q;
  // verilator lint_on UNUSEDSIGNAL
  // Partial beat and open burst.
  logic                              part_valid_q;
  logic                              part_valid_d;
  logic          [       AXI_DW-1:0] part_data_q;
  logic          [    BeatBytes-1:0] part_strb_q;
  logic          [        NendW-1:0] part_nend_q;
  logic                              open_q;
  logic                              open_d;
  logic          [         CntW-1:0] burst_cnt_q;
  logic          [         CntW-1:0] burst_cnt_d;
  logic          [       BaddrW-1:0] burst_baddr_q;
  logic          [ RETIRE_CNT_W-1:0] burst_nvec_q;
  logic          [        CTX_W-1:0] burst_ctx_q;
  logic          [       RING_W-1:0] burst_ring_q;
  logic                              burst_status_q;
  logic          [        IdleW-1:0] idle_cnt_q;
  logic          [        IdleW-1:0] idle_cnt_d;
  // W buffer fill.
  logic          [       WbufAw-1:0] wb_ptr_q;
  logic          [     WbufCntW-1:0] wb_cnt_q;
  logic          [     WbufCntW-1:0] wb_cnt_d;
  logic                              wb_full;
  // Current beat.
  logic          [       AXI_DW-1:0] cur_data;
  logic          [    BeatBytes-1:0] cur_mask;
  logic                              cur_last;
  logic                              merge;
  logic          [       AXI_DW-1:0] beat_data;
  logic          [    BeatBytes-1:0] beat_strb;
  logic          [        NendW-1:0] beat_nend;
  logic                              beat_keep;
  logic                              beat_emit;
  logic          [         CntW-1:0] beat_cnt_base;
  logic          [ RETIRE_CNT_W-1:0] beat_nvec_base;
  logic          [       BaddrW-1:0] beat_start;
  logic          [         CntW-1:0] beat_cnt_new;
  logic                              beat_close;
  // Actions.
  logic                              close_first;
  logic                              idle_close;
  logic                              do_close;
  logic                              close_go;
  logic                              do_beat;
  logic                              beat_go;
  logic                              item_done;
  logic                              item_load;
  vtm_wr_burst_t                     beat_burst;
  vtm_wr_burst_t                     flush_burst;

  // Current beat of the item and its merge with the partial beat.
  always_comb begin
    cur_data = v_data_q[AXI_DW-1:0];
    cur_mask = v_mask_q[BeatBytes-1:0];
    cur_last = (v_nb_q == NbOne);
    merge    = v_first_q & v_item_q.cont & part_valid_q;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      beat_data[8*b+:8] = (merge && !cur_mask[b]) ? part_data_q[8*b+:8] : cur_data[8*b+:8];
    end
    beat_strb = cur_mask | (merge ? part_strb_q : '0);
    beat_nend = (merge ? part_nend_q : '0) + (cur_last ? NendOne : '0);
    beat_keep = cur_last & ~v_item_q.end_aligned & ~v_item_q.close_after;
    beat_emit = ~beat_keep;
  end

  // Burst accounting for an emitted beat; it starts a burst when none is open.
  always_comb begin
    beat_cnt_base = open_q ? burst_cnt_q : '0;
    beat_nvec_base = open_q ? burst_nvec_q : '0;
    beat_start = open_q ? burst_baddr_q : v_baddr_q;
    beat_cnt_new = beat_cnt_base + CntOne;
    beat_close     = beat_emit &
        ((beat_cnt_new == CntMax) || (&v_baddr_q[PageBeatW-1:0]) ||
         (cur_last && v_item_q.close_after));
  end

  // Action of the cycle: close the open burst first (gap or idle), else walk a beat.
  always_comb begin
    wb_full     = (wb_cnt_q == WbufFull);
    close_first = v_valid_q & v_first_q & open_q & ~v_item_q.cont;
    idle_close  = ~v_valid_q & open_q & (idle_cnt_q == IdleLast);
    do_close    = close_first | idle_close;
    close_go    = do_close & ~tab_pack_full_i & ~(part_valid_q & wb_full);
    do_beat     = v_valid_q & ~close_first;
    beat_go     = do_beat & ~(beat_emit & wb_full) & ~(beat_close & tab_pack_full_i);
    item_done   = beat_go & cur_last;
    item_load   = align_pack_valid_i & align_pack_ready_o;
  end

  assign align_pack_ready_o = ~v_valid_q | item_done;

  // W buffer write: a walked beat that is emitted, or the partial beat of a flushed burst.
  always_comb begin
    pack_wbuf_we_o   = (beat_go & beat_emit) | (close_go & part_valid_q);
    pack_wbuf_addr_o = wb_ptr_q;
    pack_wbuf_data_o = beat_go ? {beat_strb, beat_data} : {part_strb_q, part_data_q};
  end

  // Burst records: closed by an emitted beat, or flushed.
  always_comb begin
    beat_burst.addr    = {beat_start, {OffW{1'b0}}};
    beat_burst.len     = WR_LEN_W'(beat_cnt_base);
    beat_burst.status  = v_item_q.status;
    beat_burst.ctx     = v_item_q.ctx;
    beat_burst.ring    = v_item_q.ring;
    beat_burst.nvec    = beat_nvec_base + RETIRE_CNT_W'(beat_nend);
    flush_burst.addr   = {burst_baddr_q, {OffW{1'b0}}};
    flush_burst.len    = WR_LEN_W'(part_valid_q ? burst_cnt_q : burst_cnt_q - CntOne);
    flush_burst.status = burst_status_q;
    flush_burst.ctx    = burst_ctx_q;
    flush_burst.ring   = burst_ring_q;
    flush_burst.nvec   = burst_nvec_q + (part_valid_q ? RETIRE_CNT_W'(part_nend_q) : '0);
    pack_tab_close_o   = (beat_go & beat_close) | close_go;
    pack_tab_burst_o   = close_go ? flush_burst : beat_burst;
  end

  // Control next state.
  always_comb begin
    v_valid_d    = item_load | (v_valid_q & ~item_done);
    part_valid_d = part_valid_q;
    open_d       = open_q;
    burst_cnt_d  = burst_cnt_q;
    if (close_go) begin
      part_valid_d = 1'b0;
      open_d       = 1'b0;
      burst_cnt_d  = '0;
    end else if (beat_go) begin
      part_valid_d = beat_keep;
      open_d       = beat_keep | ~beat_close;
      burst_cnt_d  = beat_keep ? beat_cnt_base : (beat_close ? '0 : beat_cnt_new);
    end
  end

  always_comb begin
    idle_cnt_d = '0;
    if (open_q && !v_valid_q && !close_go && (idle_cnt_q != IdleLast)) begin
      idle_cnt_d = idle_cnt_q + IdleOne;
    end else if (open_q && !v_valid_q && !close_go) begin
      idle_cnt_d = idle_cnt_q;
    end
  end

  always_comb begin
    wb_cnt_d = wb_cnt_q;
    if (pack_wbuf_we_o && !tab_pack_wbuf_pop_i) begin
      wb_cnt_d = wb_cnt_q + WbufCntOne;
    end else if (!pack_wbuf_we_o && tab_pack_wbuf_pop_i) begin
      wb_cnt_d = wb_cnt_q - WbufCntOne;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_valid_q    <= 1'b0;
      part_valid_q <= 1'b0;
      open_q       <= 1'b0;
      burst_cnt_q  <= '0;
      idle_cnt_q   <= '0;
      wb_ptr_q     <= '0;
      wb_cnt_q     <= '0;
      v_nb_q       <= '0;
      v_first_q    <= 1'b0;
    end else begin
      v_valid_q    <= v_valid_d;
      part_valid_q <= part_valid_d;
      open_q       <= open_d;
      burst_cnt_q  <= burst_cnt_d;
      idle_cnt_q   <= idle_cnt_d;
      wb_cnt_q     <= wb_cnt_d;
      if (pack_wbuf_we_o) begin
        wb_ptr_q <= wb_ptr_q + WbufPtrOne;
      end
      if (item_load) begin
        v_nb_q    <= align_pack_item_i.nbeats;
        v_first_q <= 1'b1;
      end else if (beat_go) begin
        v_nb_q    <= v_nb_q - NbOne;
        v_first_q <= 1'b0;
      end
    end
  end

  // Item datapath: loaded on intake, shifted down one beat per walked beat.
  always_ff @(posedge clk_i) begin
    if (item_load) begin
      v_item_q  <= align_pack_item_i;
      v_data_q  <= align_pack_data_i;
      v_mask_q  <= align_pack_mask_i;
      v_baddr_q <= align_pack_item_i.addr[AXI_AW-1:OffW];
    end else if (beat_go) begin
      v_data_q  <= v_data_q >> AXI_DW;
      v_mask_q  <= v_mask_q >> BeatBytes;
      v_baddr_q <= v_baddr_q + BaddrOne;
    end
  end

  // Partial beat.
  always_ff @(posedge clk_i) begin
    if (beat_go && beat_keep) begin
      part_data_q <= beat_data;
      part_strb_q <= beat_strb;
      part_nend_q <= beat_nend;
    end
  end

  // Open burst: start address and attributes when a burst starts, vector count per beat.
  always_ff @(posedge clk_i) begin
    if (beat_go && !open_q) begin
      burst_baddr_q  <= v_baddr_q;
      burst_ctx_q    <= v_item_q.ctx;
      burst_ring_q   <= v_item_q.ring;
      burst_status_q <= v_item_q.status;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_go && beat_emit && !beat_close) begin
      burst_nvec_q <= beat_nvec_base + RETIRE_CNT_W'(beat_nend);
    end else if (beat_go && !open_q) begin
      burst_nvec_q <= '0;
    end
  end

endmodule
