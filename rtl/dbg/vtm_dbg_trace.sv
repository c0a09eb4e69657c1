// vtm_dbg_trace: trace RAM of time-stamped job and tile events and its register window
//   (0x800 - 0xBFF).
// Function: events arrive by class (NCLS classes, up to NUM_RINGS sources each). Per class the
//   lowest source that passes TRACE_FILTER is loaded, with the timestamp, into the class's
//   queue register; a further passing source of the class, or an event that finds the
//   register full, is dropped and counted (TRACE_DROPPED, saturating). A round-robin arbiter
//   moves one queued event per cycle into the write register, which writes the RAM (two
//   vtm_ram_1r1w side by side) at TRACE_WPTR: in stop mode only while TRACE_COUNT is below
//   DEPTH, in wrap mode always. TRACE_RPTR selects the entry read; its RAM read is issued in
//   the cycle after it changes (register write, TRACE_DATA2 read, CLEAR). Nothing here holds a
//   source.
// Latency: event to RAM write 3 cycles (queue, arbiter, write); trace_full_o one cycle after
//   TRACE_COUNT reaches DEPTH; register answers registered, one cycle after the request.
// Handshakes: single-cycle event pulses in; win_valid_i request answered by rsp_o in the next
//   cycle; trace_full_o single-cycle pulse.
module vtm_dbg_trace
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_dbg_pkg::*;
#(
    parameter  int unsigned NCLS      = 8,
    parameter  int unsigned NUM_RINGS = 8,
    parameter  int unsigned DEPTH     = 2048,
    localparam int          PtrW      = $clog2(DEPTH)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Register request of the trace window, answered in the next cycle
    input  logic                                   win_valid_i,
    input  vtm_reg_req_t                           req_i,
    output vtm_reg_rsp_t                           rsp_o,
    // Events by class and source (registered by the sender)
    input  logic         [NCLS-1:0][NUM_RINGS-1:0] evt_valid_i,
    input  vtm_trc_evt_t [NCLS-1:0][NUM_RINGS-1:0] evt_i,
    // Trace-full event to IRQ_STATUS.TRACE_FULL
    output logic                                   trace_full_o
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_depth_check
    $error("vtm_dbg_trace: DEPTH must be a power of two of at least 2");
  end
  if (NCLS < 2 || NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_src_check
    $error("vtm_dbg_trace: NCLS must be at least 2, NUM_RINGS 1..RINGS_LIMIT");
  end

  localparam int unsigned EntryW = $bits(vtm_trc_entry_t);
  localparam int unsigned RamLoW = 64;
  localparam int unsigned SrcCntW = $clog2(NUM_RINGS + 2);  // drops of one class in a cycle
  localparam int unsigned DropW = $clog2(NCLS * (NUM_RINGS + 1) + 1);  // drops of a cycle
  localparam int ClsIdxW = (NCLS > 1) ? $clog2(NCLS) : 1;
  localparam logic [PtrW:0] Full = (PtrW + 1)'(DEPTH);
  localparam logic [PtrW:0] FullLess1 = (PtrW + 1)'(DEPTH - 1);
  localparam logic [PtrW:0] CountOne = 1;
  localparam logic [PtrW-1:0] PtrOne = 1;
  localparam logic [TRC_TIME_W-1:0] TimeOne = 1;

  // ---------------------------------------------------------------------------------------------
  // Registers of the window.
  // ---------------------------------------------------------------------------------------------
  logic                  req_wr;
  logic                  req_rd;
  logic [    APB_DW-1:0] wmask;
  logic [    APB_DW-1:0] w1;
  logic                  ctrl_wr;
  logic                  clear;
  logic                  en_q;
  logic                  wrap_q;
  logic [          31:0] filter_q;
  logic [          31:0] filter_d;
  logic [      PtrW-1:0] rptr_q;
  logic [      PtrW-1:0] rptr_d;
  logic                  rd_load_q;
  logic                  rd_load_d;
  logic [      PtrW-1:0] wptr_q;
  logic [        PtrW:0] count_q;
  logic                  wrapped_q;
  logic                  full;
  logic                  recording;
  logic [TRC_TIME_W-1:0] time_q;
  logic [          31:0] dropped_q;

  assign req_wr    = win_valid_i & req_i.write;
  assign req_rd    = win_valid_i & ~req_i.write;
  assign wmask     = vtm_strb_mask(req_i.strb);
  assign w1        = req_i.wdata & wmask;
  assign ctrl_wr   = req_wr && (req_i.addr == REG_TRACE_CTRL);
  assign clear     = ctrl_wr && w1[TRC_CTRL_CLEAR_BIT];
  assign full      = (count_q == Full);
  // Stop mode: once full, no event is taken.
  assign recording = en_q & ~(full & ~wrap_q);

  always_comb begin
    filter_d = filter_q;
    if (req_wr && (req_i.addr == REG_TRACE_FILTER)) begin
      filter_d = (w1 | (filter_q & ~wmask)) & 32'h00FF_FFFF;
    end
  end

  // Read pointer: written, advanced by a TRACE_DATA2 read, cleared; each change loads the entry.
  always_comb begin
    rptr_d    = rptr_q;
    rd_load_d = 1'b0;
    if (clear) begin
      rptr_d    = '0;
      rd_load_d = 1'b1;
    end else if (req_wr && (req_i.addr == REG_TRACE_RPTR)) begin
      rptr_d    = PtrW'(w1 | (32'(rptr_q) & ~wmask));
      rd_load_d = 1'b1;
    end else if (req_rd && (req_i.addr == REG_TRACE_DATA2)) begin
      rptr_d    = rptr_q + PtrOne;
      rd_load_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q      <= 1'b0;
      wrap_q    <= 1'b0;
      filter_q  <= TRC_FILTER_RESET;
      rptr_q    <= '0;
      rd_load_q <= 1'b0;
    end else begin
      if (ctrl_wr && req_i.strb[0]) begin
        en_q   <= req_i.wdata[TRC_CTRL_EN_BIT];
        wrap_q <= req_i.wdata[TRC_CTRL_WRAP_BIT];
      end
      filter_q  <= filter_d;
      rptr_q    <= rptr_d;
      rd_load_q <= rd_load_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else if (clear) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + TimeOne;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Filter, class selection and queue registers.
  // ---------------------------------------------------------------------------------------------
  logic           [   NCLS-1:0][NUM_RINGS-1:0] pass;
  logic           [   NCLS-1:0]                cls_hit;
  vtm_trc_evt_t   [   NCLS-1:0]                cls_evt;
  logic           [   NCLS-1:0][  SrcCntW-1:0] cls_drop;
  logic           [   NCLS-1:0]                q_valid_q;
  vtm_trc_entry_t [   NCLS-1:0]                q_entry_q;
  logic           [   NCLS-1:0]                grant;
  logic           [ClsIdxW-1:0]                grant_idx;
  logic           [   NCLS-1:0]                q_load;

  always_comb begin
    for (int unsigned c = 0; c < NCLS; c++) begin
      logic [SrcCntW-1:0] n;
      n          = '0;
      cls_hit[c] = 1'b0;
      cls_evt[c] = evt_i[c][0];
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        pass[c][r] = evt_valid_i[c][r] & recording &
            filter_q[TRC_FILTER_KIND_LSB+32'(evt_i[c][r].kind)] &
            filter_q[TRC_FILTER_RING_LSB+32'(evt_i[c][r].ring)];
        n = n + SrcCntW'(pass[c][r]);
      end
      // The lowest passing source is queued.
      for (int r = NUM_RINGS - 1; r >= 0; r--) begin
        if (pass[c][r]) begin
          cls_hit[c] = 1'b1;
          cls_evt[c] = evt_i[c][r];
        end
      end
      // A class register that is granted this cycle takes the new event.
      q_load[c]   = cls_hit[c] & (~q_valid_q[c] | grant[c]);
      cls_drop[c] = (n == '0) ? '0 : (n - SrcCntW'(q_load[c]));
    end
  end

  for (genvar c = 0; c < NCLS; c++) begin : gen_queue
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        q_valid_q[c] <= 1'b0;
      end else if (clear) begin
        q_valid_q[c] <= 1'b0;
      end else begin
        q_valid_q[c] <= q_load[c] | (q_valid_q[c] & ~grant[c]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (q_load[c]) begin
        q_entry_q[c].time_stamp <= time_q;
        q_entry_q[c].evt        <= cls_evt[c];
      end
    end
  end

  vtm_rr_arb #(
      .N(NCLS)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (q_valid_q),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (q_valid_q != '0)
  );

  // ---------------------------------------------------------------------------------------------
  // Dropped events: per-class counts registered, summed, then added (saturating).
  // ---------------------------------------------------------------------------------------------
  logic [ NCLS-1:0][SrcCntW-1:0] cls_drop_q;
  logic [DropW-1:0]              drop_sum_d;
  logic [DropW-1:0]              drop_sum_q;
  logic [     32:0]              dropped_add;

  always_comb begin
    drop_sum_d = '0;
    for (int unsigned c = 0; c < NCLS; c++) begin
      drop_sum_d = drop_sum_d + DropW'(cls_drop_q[c]);
    end
    dropped_add = {1'b0, dropped_q} + 33'(drop_sum_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_drop_q <= '0;
      drop_sum_q <= '0;
      dropped_q  <= '0;
    end else if (clear) begin
      cls_drop_q <= '0;
      drop_sum_q <= '0;
      dropped_q  <= '0;
    end else begin
      cls_drop_q <= cls_drop;
      drop_sum_q <= drop_sum_d;
      dropped_q  <= dropped_add[32] ? '1 : dropped_add[31:0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write register and RAM write.
  // ---------------------------------------------------------------------------------------------
  logic           w_valid_q;
  vtm_trc_entry_t w_entry_q;
  logic           ram_we;
  logic           full_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (clear) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= (q_valid_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (q_valid_q != '0) begin
      w_entry_q <= q_entry_q[grant_idx];
    end
  end

  // In stop mode an entry that finds the RAM full is discarded.
  assign ram_we = w_valid_q & (wrap_q | ~full);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q     <= '0;
      count_q    <= '0;
      wrapped_q  <= 1'b0;
      full_evt_q <= 1'b0;
    end else if (clear) begin
      wptr_q     <= '0;
      count_q    <= '0;
      wrapped_q  <= 1'b0;
      full_evt_q <= 1'b0;
    end else begin
      full_evt_q <= ram_we & (count_q == FullLess1);
      if (ram_we) begin
        wptr_q <= wptr_q + PtrOne;
        if (!full) begin
          count_q <= count_q + CountOne;
        end else begin
          wrapped_q <= 1'b1;
        end
      end
    end
  end

  assign trace_full_o = full_evt_q;

  // The entry is kept in two RAMs of the same depth, the low RamLoW bits and the rest, so that
  // the 64-entry trace of the test-chip configuration (64 x 64 bits) stays at the layout flow's
  // macro threshold and is built from flops; the 2048-entry one becomes two macros.
  vtm_trc_entry_t              rd_entry;
  logic           [EntryW-1:0] rd_bits;
  logic           [EntryW-1:0] wr_bits;

  assign wr_bits = w_entry_q;

  vtm_ram_1r1w #(
      .WIDTH(RamLoW),
      .DEPTH(DEPTH)
  ) u_ram_lo (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(wptr_q),
      .wdata_i(wr_bits[RamLoW-1:0]),
      .re_i   (rd_load_q),
      .raddr_i(rptr_q),
      .rdata_o(rd_bits[RamLoW-1:0])
  );

  vtm_ram_1r1w #(
      .WIDTH(EntryW - RamLoW),
      .DEPTH(DEPTH)
  ) u_ram_hi (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(wptr_q),
      .wdata_i(wr_bits[EntryW-1:RamLoW]),
      .re_i   (rd_load_q),
      .raddr_i(rptr_q),
      .rdata_o(rd_bits[EntryW-1:RamLoW])
  );

  assign rd_entry = vtm_trc_entry_t'(rd_bits);

  // ---------------------------------------------------------------------------------------------
  // Read data, registered.
  // ---------------------------------------------------------------------------------------------
  vtm_reg_rsp_t rsp_d;
  vtm_reg_rsp_t rsp_q;

  always_comb begin
    logic [31:0] d;
    logic        ro;
    d = '0;
    ro = 1'b1;
    rsp_d = '0;
    case (req_i.addr)
      REG_TRACE_CTRL: begin
        d[TRC_CTRL_EN_BIT]   = en_q;
        d[TRC_CTRL_WRAP_BIT] = wrap_q;
        ro                   = 1'b0;
      end
      REG_TRACE_FILTER: begin
        d  = filter_q;
        ro = 1'b0;
      end
      REG_TRACE_STATUS: begin
        d[TRC_STATUS_FULL_BIT]    = full;
        d[TRC_STATUS_WRAPPED_BIT] = wrapped_q;
      end
      REG_TRACE_WPTR:    d = 32'(wptr_q);
      REG_TRACE_COUNT:   d = 32'(count_q);
      REG_TRACE_DROPPED: d = dropped_q;
      REG_TRACE_RPTR: begin
        d  = 32'(rptr_q);
        ro = 1'b0;
      end
      REG_TRACE_DATA0:   d = rd_entry.time_stamp;
      REG_TRACE_DATA1: begin
        d[TRC_D1_KIND_LSB+:4]        = rd_entry.evt.kind;
        d[TRC_D1_RING_LSB+:RING_W]   = rd_entry.evt.ring;
        d[TRC_D1_ENGINE_BIT]         = rd_entry.evt.engine;
        d[TRC_D1_TAG_LSB+:TRC_TAG_W] = rd_entry.evt.tag;
      end
      REG_TRACE_DATA2:   d = 32'(rd_entry.evt.arg);
      default: begin
        rsp_d.slverr = 1'b1;
      end
    endcase
    if (!rsp_d.slverr) begin
      rsp_d.slverr = req_i.write & ro;
      rsp_d.rdata  = req_i.write ? '0 : d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_i) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_o = rsp_q;

endmodule
