// vtm_wr_burst_tab: write DMA burst table, AW/W issue, B handling and retirement.
// Function: a circular table of AXI_WR_IDS closed bursts; the entry index is the burst's AWID, so
//   each outstanding burst has its own ID and an ID is reused only after its B has been retired.
//   Pointers walk the table in order: AW issue, AW accepted, W data, retire. W beats of a burst
//   are read from the W buffer only after the burst's AW handshake, so data never leads its
//   address and W beats follow AW order. B marks its entry done (BREADY is always high: the
//   entry exists). LLR bursts retire in issue order, so a vector split across two bursts retires
//   only when both are answered: vtm_retire_t {ctx, nvec, err}. A status burst is acknowledged
//   (vtm_status_ack_t) in the cycle after its own B, whatever older bursts still wait: its job's
//   LLR bursts all retired before the status write was requested, so nothing it reports depends
//   on an older entry; the entry itself stays until it is the oldest, so its ID is not reused
//   early. Killed vectors share the retire port with the LLR bursts; the two alternate when both
//   wait.
// Latency: close to AWVALID 2 cycles; AW handshake to first WVALID 3 cycles (buffer read,
//   output FIFO); B to retire 1 cycle when the entry is the oldest; B to status ack 1 cycle.
// Throughput: one W beat per cycle; one retire per cycle.
// Handshakes: pack_tab_close_i strobe (only while tab_pack_full_o is low); AXI AW (skid), W (FIFO
//   with registered outputs), B valid/ready; align_tab_kill valid/ready; retire and status ack
//   are single-cycle pulses.
module vtm_wr_burst_tab
  import vtm_pkg::*;
  import vtm_wr_pkg::*;
#(
    parameter int unsigned AXI_DW = 128,
    parameter int unsigned WBUF_DEPTH = 32,
    localparam int unsigned WbufAw = unsigned'($clog2(WBUF_DEPTH))
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // AXI attributes from the register file
    input  logic            [                3:0] regs_wr_awcache_i,
    input  logic            [                2:0] regs_wr_awprot_i,
    // Closed bursts from the packer
    input  logic                                  pack_tab_close_i,
    input  vtm_wr_burst_t                         pack_tab_burst_i,
    output logic                                  tab_pack_full_o,
    // W buffer read port ({strobes, data} per beat, one-cycle latency)
    output logic                                  tab_wbuf_re_o,
    output logic            [         WbufAw-1:0] tab_wbuf_addr_o,
    input  logic            [AXI_DW+AXI_DW/8-1:0] wbuf_tab_data_i,
    output logic                                  tab_pack_wbuf_pop_o,
    // Killed vectors: one-vector retire requests
    input  logic                                  align_tab_kill_valid_i,
    output logic                                  tab_align_kill_ready_o,
    input  logic            [          CTX_W-1:0] align_tab_kill_ctx_i,
    // Retire and status acknowledge to the job manager, single-cycle pulses
    output logic                                  wr_jm_retire_valid_o,
    output vtm_retire_t                           wr_jm_retire_o,
    output logic                                  wr_jm_status_ack_valid_o,
    output vtm_status_ack_t                       wr_jm_status_ack_o,
    // AXI4 write address channel
    output logic            [      AXI_WID_W-1:0] m_axi_awid_o,
    output logic            [         AXI_AW-1:0] m_axi_awaddr_o,
    output logic            [                7:0] m_axi_awlen_o,
    output logic            [                2:0] m_axi_awsize_o,
    output logic            [                1:0] m_axi_awburst_o,
    output logic            [                3:0] m_axi_awcache_o,
    output logic            [                2:0] m_axi_awprot_o,
    output logic                                  m_axi_awvalid_o,
    input  logic                                  m_axi_awready_i,
    // AXI4 write data channel
    output logic            [         AXI_DW-1:0] m_axi_wdata_o,
    output logic            [       AXI_DW/8-1:0] m_axi_wstrb_o,
    output logic                                  m_axi_wlast_o,
    output logic                                  m_axi_wvalid_o,
    input  logic                                  m_axi_wready_i,
    // AXI4 write response channel
    input  logic            [      AXI_WID_W-1:0] m_axi_bid_i,
    // BRESP bit 0 only tells OKAY from EXOKAY, both success.
    // verilator lint_off UNUSEDSIGNAL
    input  logic            [                1:0] m_axi_bresp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                  m_axi_bvalid_i,
    output logic                                  m_axi_bready_o
);

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned OffW = unsigned'($clog2(BeatBytes));
  localparam int unsigned IdxW = AXI_WID_W;
  localparam int unsigned PtrW = IdxW + 1;
  localparam int unsigned WDataW = AXI_DW + BeatBytes + 1;
  // W output queue: covers the read in the buffer RAM, the push and the head, so a beat is read
  // every cycle while the bus takes every cycle (credit = entries + read in flight < depth).
  localparam int unsigned WOutDepth = 3;
  localparam int unsigned WOutCntW = unsigned'($clog2(WOutDepth + 1));
  localparam logic [PtrW-1:0] PtrOne = 1;
  localparam logic [WR_LEN_W-1:0] BeatOne = 1;
  localparam logic [WbufAw-1:0] WbufPtrOne = 1;
  localparam logic [2:0] AwSize = 3'(OffW);

  if ((AXI_DW != 64) && (AXI_DW != 128)) begin : gen_dw_check
    $error("vtm_wr_burst_tab: AXI_DW must be 64 or 128");
  end
  if ((1 << IdxW) != AXI_WR_IDS) begin : gen_ids_check
    $error("vtm_wr_burst_tab: AXI_WR_IDS must be a power of two");
  end

  typedef struct packed {
    logic [AXI_WID_W-1:0] id;
    logic [AXI_AW-1:0]    addr;
    logic [WR_LEN_W-1:0]  len;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } vtm_wr_aw_t;

  // Table.
  vtm_wr_burst_t   [AXI_WR_IDS-1:0] burst_q;
  logic            [AXI_WR_IDS-1:0] done_q;
  logic            [AXI_WR_IDS-1:0] done_d;
  logic            [AXI_WR_IDS-1:0] err_q;
  logic            [AXI_WR_IDS-1:0] err_d;
  logic            [      PtrW-1:0] tail_q;
  logic            [      PtrW-1:0] aw_ptr_q;
  logic            [      PtrW-1:0] awdone_ptr_q;
  logic            [      PtrW-1:0] w_ptr_q;
  logic            [      PtrW-1:0] head_q;
  // AW.
  logic                             aw_in_valid;
  logic                             aw_in_ready;
  vtm_wr_aw_t                       aw_in_data;
  vtm_wr_aw_t                       aw_out_data;
  logic                             aw_issue;
  logic                             aw_accept;
  // W.
  logic                             w_avail;
  logic                             w_credit;
  logic                             w_read;
  logic                             w_read_last;
  logic            [  WR_LEN_W-1:0] w_beat_q;
  logic            [    WbufAw-1:0] w_rd_ptr_q;
  logic                             w_inflight_q;
  logic                             w_inflight_last_q;
  // The credit check keeps the W FIFO from filling: its ready is observed by the checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic                             w_fifo_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic            [    WDataW-1:0] w_fifo_in_data;
  logic            [    WDataW-1:0] w_fifo_out_data;
  logic            [  WOutCntW-1:0] w_fifo_count;
  // B and retire.
  logic                             b_accept;
  logic                             b_status;
  logic                             bready_q;
  // The head entry's length was used by W already.
  // verilator lint_off UNUSEDSIGNAL
  vtm_wr_burst_t                    head_burst;
  // verilator lint_on UNUSEDSIGNAL
  logic                             head_done;
  logic                             head_llr;
  logic                             head_status;
  logic                             grant_kill;
  logic                             grant_head;
  logic                             prio_kill_q;
  logic                             prio_kill_d;
  logic                             head_pop;
  logic                             retire_valid_q;
  vtm_retire_t                      retire_q;
  vtm_retire_t                      retire_d;
  logic                             ack_valid_q;
  vtm_status_ack_t                  ack_q;
  vtm_status_ack_t                  ack_d;

  assign tab_pack_full_o = (tail_q[IdxW] != head_q[IdxW]) && (tail_q[IdxW-1:0] == head_q[IdxW-1:0]);

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < AXI_WR_IDS; i++) begin
      if (pack_tab_close_i && (tail_q[IdxW-1:0] == IdxW'(i))) begin
        burst_q[i] <= pack_tab_burst_i;
      end
    end
  end

  // AW issue in table order; the attributes are sampled with the burst.
  always_comb begin
    aw_in_valid      = (aw_ptr_q != tail_q);
    aw_in_data.id    = aw_ptr_q[IdxW-1:0];
    aw_in_data.addr  = burst_q[aw_ptr_q[IdxW-1:0]].addr;
    aw_in_data.len   = burst_q[aw_ptr_q[IdxW-1:0]].len;
    aw_in_data.cache = regs_wr_awcache_i;
    aw_in_data.prot  = regs_wr_awprot_i;
    aw_issue         = aw_in_valid & aw_in_ready;
    aw_accept        = m_axi_awvalid_o & m_axi_awready_i;
  end

  vtm_skid #(
      .WIDTH($bits(vtm_wr_aw_t))
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_in_valid),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in_data),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_out_data)
  );

  assign m_axi_awid_o    = aw_out_data.id;
  assign m_axi_awaddr_o  = aw_out_data.addr;
  assign m_axi_awlen_o   = 8'(aw_out_data.len);
  assign m_axi_awsize_o  = AwSize;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awcache_o = aw_out_data.cache;
  assign m_axi_awprot_o  = aw_out_data.prot;

  // W: beats of the oldest burst whose AW has been accepted, read ahead into the output FIFO.
  always_comb begin
    w_avail = (w_ptr_q != awdone_ptr_q);
    w_credit        = ({1'b0, w_fifo_count} + {{WOutCntW{1'b0}}, w_inflight_q}) <
        (WOutCntW + 1)'(WOutDepth);
    w_read = w_avail & w_credit;
    w_read_last = (w_beat_q == burst_q[w_ptr_q[IdxW-1:0]].len);
    tab_wbuf_re_o = w_read;
    tab_wbuf_addr_o = w_rd_ptr_q;
    w_fifo_in_data = {wbuf_tab_data_i, w_inflight_last_q};
  end

  assign tab_pack_wbuf_pop_o = w_read;

  vtm_fifo #(
      .WIDTH(WDataW),
      .DEPTH(WOutDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_inflight_q),
      .in_ready_o (w_fifo_in_ready),
      .in_data_i  (w_fifo_in_data),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (w_fifo_out_data),
      .count_o    (w_fifo_count)
  );

  assign {m_axi_wstrb_o, m_axi_wdata_o, m_axi_wlast_o} = w_fifo_out_data;

  // B: mark the entry done; BREADY is high out of reset.
  always_comb begin
    b_accept = m_axi_bvalid_i & bready_q;
    b_status = b_accept & burst_q[m_axi_bid_i].status;
    done_d   = done_q;
    err_d    = err_q;
    if (head_pop) begin
      done_d[head_q[IdxW-1:0]] = 1'b0;
    end
    if (b_accept) begin
      done_d[m_axi_bid_i] = 1'b1;
      err_d[m_axi_bid_i]  = m_axi_bresp_i[1];
    end
  end

  // Retire in table order; killed-vector retires and LLR bursts alternate on conflict.
  always_comb begin
    head_burst  = burst_q[head_q[IdxW-1:0]];
    head_done   = (head_q != awdone_ptr_q) & done_q[head_q[IdxW-1:0]];
    head_llr    = head_done & ~head_burst.status;
    head_status = head_done & head_burst.status;
    grant_kill  = align_tab_kill_valid_i & (~head_llr | prio_kill_q);
    grant_head  = head_llr & ~grant_kill;
    head_pop    = grant_head | head_status;
    prio_kill_d = prio_kill_q;
    if (align_tab_kill_valid_i && head_llr) begin
      prio_kill_d = ~grant_kill;
    end
  end

  assign tab_align_kill_ready_o = grant_kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q            <= '0;
      aw_ptr_q          <= '0;
      awdone_ptr_q      <= '0;
      w_ptr_q           <= '0;
      head_q            <= '0;
      done_q            <= '0;
      err_q             <= '0;
      w_beat_q          <= '0;
      w_rd_ptr_q        <= '0;
      w_inflight_q      <= 1'b0;
      w_inflight_last_q <= 1'b0;
      bready_q          <= 1'b0;
      prio_kill_q       <= 1'b0;
      retire_valid_q    <= 1'b0;
      ack_valid_q       <= 1'b0;
    end else begin
      if (pack_tab_close_i) begin
        tail_q <= tail_q + PtrOne;
      end
      if (aw_issue) begin
        aw_ptr_q <= aw_ptr_q + PtrOne;
      end
      if (aw_accept) begin
        awdone_ptr_q <= awdone_ptr_q + PtrOne;
      end
      if (w_read) begin
        w_rd_ptr_q <= w_rd_ptr_q + WbufPtrOne;
        w_beat_q   <= w_read_last ? '0 : w_beat_q + BeatOne;
        if (w_read_last) begin
          w_ptr_q <= w_ptr_q + PtrOne;
        end
      end
      if (head_pop) begin
        head_q <= head_q + PtrOne;
      end
      done_q            <= done_d;
      err_q             <= err_d;
      w_inflight_q      <= w_read;
      w_inflight_last_q <= w_read_last;
      bready_q          <= 1'b1;
      prio_kill_q       <= prio_kill_d;
      retire_valid_q    <= grant_kill | grant_head;
      ack_valid_q       <= b_status;
    end
  end

  // Retire and acknowledge payloads.
  always_comb begin
    if (grant_kill) begin
      retire_d.ctx  = align_tab_kill_ctx_i;
      retire_d.nvec = RETIRE_CNT_W'(1);
      retire_d.addr = '0;
      retire_d.err  = 1'b0;
    end else begin
      retire_d.ctx  = head_burst.ctx;
      retire_d.nvec = head_burst.nvec;
      retire_d.addr = head_burst.addr;
      retire_d.err  = err_q[head_q[IdxW-1:0]];
    end
    ack_d.ring = burst_q[m_axi_bid_i].ring;
    ack_d.err  = m_axi_bresp_i[1];
  end

  always_ff @(posedge clk_i) begin
    if (grant_kill || grant_head) begin
      retire_q <= retire_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_status) begin
      ack_q <= ack_d;
    end
  end

  assign m_axi_bready_o = bready_q;
  assign wr_jm_retire_valid_o = retire_valid_q;
  assign wr_jm_retire_o = retire_q;
  assign wr_jm_status_ack_valid_o = ack_valid_q;
  assign wr_jm_status_ack_o = ack_q;

endmodule
