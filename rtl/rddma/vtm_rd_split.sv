// vtm_rd_split: read DMA command splitter and AR issue.
// Function: holds one fetch command and cuts it into INCR bursts of full-width beats: a burst
//   ends at 16 beats, at the 4 KB boundary or at the end of the command. The first burst starts
//   at the address rounded down to the bus width; the lanes outside the command are marked in the
//   burst record (first lane of the first beat, last lane of the last beat). Each burst takes the
//   lowest free read ID and writes its record into the read-ID table in the cycle it enters the
//   AR skid buffer, so the table entry exists before the subordinate can answer.
// Latency: a command accepted in cycle t issues its first burst in cycle t+1; the AR skid adds
//   one cycle to the bus.
// Throughput: one burst per cycle while a read ID is free; a one-burst command is accepted every
//   cycle (the next command is taken in the cycle the last burst of the current one issues).
// Handshakes: jm_rd_fetch valid/ready; m_axi_ar valid/ready through a vtm_skid; split_tab_alloc_o
//   is a single-cycle write strobe into the table (at the ID given by tab_split_id_i).
module vtm_rd_split
  import vtm_pkg::*;
  import vtm_rd_pkg::*;
#(
    parameter int unsigned AXI_DW = 128
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Fetch commands from the job manager
    input  logic                           jm_rd_fetch_valid_i,
    output logic                           jm_rd_fetch_ready_o,
    input  vtm_fetch_cmd_t                 jm_rd_fetch_i,
    // AXI attributes from the register file
    input  logic           [          3:0] regs_rd_arcache_i,
    input  logic           [          2:0] regs_rd_arprot_i,
    // Free read ID from the read-ID table
    input  logic                           tab_split_id_avail_i,
    input  logic           [AXI_RID_W-1:0] tab_split_id_i,
    // Burst record into the read-ID table
    output logic                           split_tab_alloc_o,
    output vtm_rd_burst_t                  split_tab_burst_o,
    // AXI4 read address channel
    output logic           [AXI_RID_W-1:0] m_axi_arid_o,
    output logic           [   AXI_AW-1:0] m_axi_araddr_o,
    output logic           [          7:0] m_axi_arlen_o,
    output logic           [          2:0] m_axi_arsize_o,
    output logic           [          1:0] m_axi_arburst_o,
    output logic           [          3:0] m_axi_arcache_o,
    output logic           [          2:0] m_axi_arprot_o,
    output logic                           m_axi_arvalid_o,
    input  logic                           m_axi_arready_i
);

  localparam int unsigned BeatBytes = AXI_DW / 8;
  localparam int unsigned OffW = unsigned'($clog2(BeatBytes));
  localparam int unsigned Lanes = AXI_DW / 32;
  localparam int unsigned LaneW = unsigned'($clog2(Lanes));
  localparam int unsigned BaddrW = AXI_AW - OffW;
  // Beat index inside a 4 KB page, and inside a 16-beat block.
  localparam int unsigned PageBeatW = unsigned'($clog2(AXI_4KB)) - OffW;
  localparam int unsigned BurstW = unsigned'($clog2(AXI_BURST_MAX));
  localparam int unsigned BurstCntW = BurstW + 1;
  // Command length in 32-bit words, and its span in beats (start lane included).
  localparam int unsigned WordsW = FETCH_LEN_W - 2;
  localparam int unsigned SpanW = WordsW + 1;
  localparam int unsigned BeatsW = SpanW - LaneW;
  localparam logic [BurstCntW-1:0] BurstMax = BurstCntW'(AXI_BURST_MAX);
  localparam logic [BurstCntW-1:0] BurstOne = 1;
  localparam logic [LaneW-1:0] LaneOne = 1;
  localparam logic [SpanW-1:0] SpanRound = SpanW'(Lanes - 1);
  localparam logic [2:0] ArSize = 3'(OffW);

  if ((AXI_DW != 64) && (AXI_DW != 128)) begin : gen_dw_check
    $error("vtm_rd_split: AXI_DW must be 64 or 128");
  end
  if (PageBeatW <= BurstW) begin : gen_page_check
    $error("vtm_rd_split: a 4 KB page must hold more than one 16-beat block");
  end

  // AR channel payload through the skid buffer.
  typedef struct packed {
    logic [AXI_RID_W-1:0] id;
    logic [AXI_AW-1:0]    addr;
    logic [BurstW-1:0]    len;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } vtm_rd_ar_t;

  // Command fields that stay with every burst of the command.
  typedef struct packed {
    vtm_fetch_dest_e      dest;
    logic [CTX_W-1:0]     ctx;
    logic [RING_W-1:0]    ring;
    logic [QR_IDX_W-1:0]  engine;
    logic [TB_SLOT_W-1:0] slot;
  } vtm_rd_cmd_attr_t;

  // Command intake.
  logic                             cmd_accept;
  logic             [    LaneW-1:0] cmd_lane;
  logic             [   WordsW-1:0] cmd_words;
  logic             [   BeatsW-1:0] cmd_beats;
  logic             [    LaneW-1:0] cmd_lane_last;
  logic             [TB_ELEM_W-1:0] cmd_elem;
  // Splitter state.
  logic                             cmd_valid_q;
  logic                             cmd_valid_d;
  vtm_rd_cmd_attr_t                 attr_q;
  logic             [   BaddrW-1:0] baddr_q;
  logic             [   BaddrW-1:0] baddr_d;
  logic             [   BeatsW-1:0] beats_q;
  logic             [   BeatsW-1:0] beats_d;
  logic             [TB_ELEM_W-1:0] elem_q;
  logic             [TB_ELEM_W-1:0] elem_d;
  logic                             first_q;
  logic             [    LaneW-1:0] lane_first_q;
  logic             [    LaneW-1:0] lane_last_q;
  // Current burst.
  logic                             page_tail;
  logic             [BurstCntW-1:0] burst_cap;
  logic                             burst_last;
  logic             [BurstCntW-1:0] burst_beats;
  logic                             issue;
  logic                             split_ar_valid;
  logic                             split_ar_ready;
  vtm_rd_ar_t                       split_ar_data;
  vtm_rd_ar_t                       ar_data;

  // Intake arithmetic: lanes and beats of the whole command, lane-0 element of its first beat.
  always_comb begin
    cmd_lane      = jm_rd_fetch_i.addr[OffW-1:2];
    cmd_words     = jm_rd_fetch_i.nbytes[FETCH_LEN_W-1:2];
    cmd_beats     = BeatsW'((SpanW'(cmd_lane) + SpanW'(cmd_words) + SpanRound) >> LaneW);
    cmd_lane_last = cmd_lane + cmd_words[LaneW-1:0] - LaneOne;
    if (jm_rd_fetch_i.dest == FETCH_DESC) begin
      cmd_elem = jm_rd_fetch_i.addr[TB_ELEM_W+1:2] & ~TB_ELEM_W'(Lanes - 1);
    end else begin
      cmd_elem = jm_rd_fetch_i.elem - TB_ELEM_W'(cmd_lane);
    end
  end

  // Burst length: up to 16 beats, cut at the 4 KB page end (only the page's last 16-beat block
  // can reach it) and at the end of the command.
  always_comb begin
    page_tail   = &baddr_q[PageBeatW-1:BurstW];
    burst_cap   = page_tail ? (BurstMax - BurstCntW'(baddr_q[BurstW-1:0])) : BurstMax;
    burst_last  = (beats_q <= BeatsW'(burst_cap));
    burst_beats = burst_last ? beats_q[BurstCntW-1:0] : burst_cap;
    issue       = cmd_valid_q & tab_split_id_avail_i & split_ar_ready;
    cmd_accept  = jm_rd_fetch_valid_i & jm_rd_fetch_ready_o;
  end

  assign jm_rd_fetch_ready_o = ~cmd_valid_q | (issue & burst_last);

  // Next burst position.
  always_comb begin
    cmd_valid_d = cmd_valid_q;
    if (cmd_accept) begin
      cmd_valid_d = 1'b1;
    end else if (issue && burst_last) begin
      cmd_valid_d = 1'b0;
    end
    baddr_d = baddr_q + BaddrW'(burst_beats);
    beats_d = beats_q - BeatsW'(burst_beats);
    elem_d  = elem_q + TB_ELEM_W'({burst_beats, {LaneW{1'b0}}});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= cmd_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_accept) begin
      attr_q.dest   <= jm_rd_fetch_i.dest;
      attr_q.ctx    <= jm_rd_fetch_i.ctx;
      attr_q.ring   <= jm_rd_fetch_i.ring;
      attr_q.engine <= jm_rd_fetch_i.engine;
      attr_q.slot   <= jm_rd_fetch_i.slot;
      lane_first_q  <= cmd_lane;
      lane_last_q   <= cmd_lane_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_accept) begin
      baddr_q <= jm_rd_fetch_i.addr[AXI_AW-1:OffW];
      beats_q <= cmd_beats;
      elem_q  <= cmd_elem;
      first_q <= 1'b1;
    end else if (issue) begin
      baddr_q <= baddr_d;
      beats_q <= beats_d;
      elem_q  <= elem_d;
      first_q <= 1'b0;
    end
  end

  // Burst record for the read-ID table.
  always_comb begin
    split_tab_burst_o            = '0;
    split_tab_burst_o.dest       = attr_q.dest;
    split_tab_burst_o.ctx        = attr_q.ctx;
    split_tab_burst_o.ring       = attr_q.ring;
    split_tab_burst_o.engine     = attr_q.engine;
    split_tab_burst_o.slot       = attr_q.slot;
    split_tab_burst_o.elem       = elem_q;
    split_tab_burst_o.lane_first = RD_LANE_W'(first_q ? lane_first_q : '0);
    split_tab_burst_o.lane_last  = RD_LANE_W'(burst_last ? lane_last_q : LaneW'(Lanes - 1));
    split_tab_burst_o.addr       = {baddr_q, {OffW{1'b0}}};
  end

  assign split_tab_alloc_o = issue;

  // AR channel: the attributes are sampled with the burst so they stay stable on the bus. The
  // skid's ready is a flop, so offering the burst only when it is taken forms no loop and keeps
  // the ID (the lowest free one, which a returning RLAST can change) out of a held transfer.
  always_comb begin
    split_ar_valid      = issue;
    split_ar_data.id    = tab_split_id_i;
    split_ar_data.addr  = {baddr_q, {OffW{1'b0}}};
    split_ar_data.len   = BurstW'(burst_beats - BurstOne);
    split_ar_data.cache = regs_rd_arcache_i;
    split_ar_data.prot  = regs_rd_arprot_i;
  end

  vtm_skid #(
      .WIDTH($bits(vtm_rd_ar_t))
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (split_ar_valid),
      .in_ready_o (split_ar_ready),
      .in_data_i  (split_ar_data),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_data)
  );

  assign m_axi_arid_o    = ar_data.id;
  assign m_axi_araddr_o  = ar_data.addr;
  assign m_axi_arlen_o   = 8'(ar_data.len);
  assign m_axi_arsize_o  = ArSize;
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arcache_o = ar_data.cache;
  assign m_axi_arprot_o  = ar_data.prot;

endmodule
