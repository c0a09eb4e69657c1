// vtm_rd_resp: read DMA read-ID table and R channel routing.
// Function: a register file of AXI_RD_IDS burst records indexed by RID (written by the splitter,
//   read by each returning beat; no search), with per-ID state: lane-0 element of the next beat,
//   first-beat flag, error seen. Each R beat is looked up by its RID and becomes a tile-buffer
//   beat (vtm_tb_beat_t, lanes outside the fetch marked invalid) or a descriptor beat for the job
//   manager. RLAST frees the ID. SLVERR/DECERR set the beat's err flag; at RLAST of a tile burst
//   that saw an error a vtm_rd_err_t pulse reports the context and the burst address. The lowest
//   free ID is offered to the splitter.
// Latency: R beat to tile-buffer or descriptor output 2 cycles (R skid, output register).
// Back-pressure: tile beats are never stalled. Descriptor beats enter a two-entry skid buffer;
//   while it is full a descriptor beat at the head of the R skid waits, which stops all R beats
//   (RREADY falls when the R skid fills). No beat is dropped.
// Handshakes: m_axi_r valid/ready through a vtm_skid; rd_jm_desc valid/ready; rd_tb_valid_o and
//   rd_jm_err_valid_o are single-cycle strobes.
module vtm_rd_resp
  import vtm_pkg::*;
  import vtm_rd_pkg::*;
#(
    parameter int unsigned AXI_DW = 128,
    parameter int unsigned NUM_QR = 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Burst records from the splitter
    input  logic                           split_tab_alloc_i,
    input  vtm_rd_burst_t                  split_tab_burst_i,
    output logic                           tab_split_id_avail_o,
    output logic           [AXI_RID_W-1:0] tab_split_id_o,
    // AXI4 read data channel
    input  logic           [AXI_RID_W-1:0] m_axi_rid_i,
    input  logic           [   AXI_DW-1:0] m_axi_rdata_i,
    input  logic           [          1:0] m_axi_rresp_i,
    input  logic                           m_axi_rlast_i,
    input  logic                           m_axi_rvalid_i,
    output logic                           m_axi_rready_o,
    // Beats to the tile buffers (one valid per engine), always accepted
    output logic           [   NUM_QR-1:0] rd_tb_valid_o,
    output vtm_tb_beat_t                   rd_tb_beat_o,
    output logic           [   AXI_DW-1:0] rd_tb_data_o,
    // Descriptor beats to the job manager
    output logic                           rd_jm_desc_valid_o,
    input  logic                           rd_jm_desc_ready_i,
    output vtm_desc_beat_t                 rd_jm_desc_beat_o,
    output logic           [   AXI_DW-1:0] rd_jm_desc_data_o,
    // Read error of a tile burst, single-cycle pulse
    output logic                           rd_jm_err_valid_o,
    output vtm_rd_err_t                    rd_jm_err_o
);

  localparam int unsigned Lanes = AXI_DW / 32;
  localparam int unsigned LaneW = unsigned'($clog2(Lanes));
  localparam int unsigned DescWordW = unsigned'($clog2(DESC_WORDS));
  localparam int unsigned DescBeatW = DescWordW - LaneW;
  localparam logic [DescBeatW-1:0] DescBeatLast = '1;
  localparam logic [TB_ELEM_W-1:0] ElemStep = TB_ELEM_W'(Lanes);

  if ((AXI_DW != 64) && (AXI_DW != 128)) begin : gen_dw_check
    $error("vtm_rd_resp: AXI_DW must be 64 or 128");
  end
  if ((NUM_QR < 1) || (NUM_QR > QR_LIMIT)) begin : gen_qr_check
    $error("vtm_rd_resp: NUM_QR must be 1..QR_LIMIT");
  end

  typedef struct packed {
    logic [AXI_RID_W-1:0] id;
    logic [AXI_DW-1:0]    data;
    logic [1:0]           resp;
    logic                 last;
  } vtm_rd_r_t;

  typedef struct packed {
    vtm_desc_beat_t    beat;
    logic [AXI_DW-1:0] data;
  } vtm_rd_desc_t;

  // Read-ID table.
  vtm_rd_burst_t [    AXI_RD_IDS-1:0]                burst_q;
  logic          [    AXI_RD_IDS-1:0][TB_ELEM_W-1:0] elem_q;
  logic          [    AXI_RD_IDS-1:0]                first_q;
  logic          [    AXI_RD_IDS-1:0]                err_q;
  logic          [    AXI_RD_IDS-1:0]                free_q;
  logic          [    AXI_RD_IDS-1:0]                free_d;
  logic          [    AXI_RD_IDS-1:0]                alloc_hit;
  logic          [    AXI_RD_IDS-1:0]                beat_hit;
  logic          [     AXI_RID_W-1:0]                free_id;
  // R beat at the head of the skid.
  logic                                              r_valid;
  logic                                              r_ready;
  vtm_rd_r_t                                         r_beat;
  logic                                              r_fire;
  logic                                              r_known;
  // The record's elem field is the start value; the running value lives in elem_q.
  // verilator lint_off UNUSEDSIGNAL
  vtm_rd_burst_t                                     r_burst;
  // verilator lint_on UNUSEDSIGNAL
  logic          [     TB_ELEM_W-1:0]                r_elem;
  logic                                              r_first;
  logic                                              r_beat_err;
  logic                                              r_burst_err;
  logic                                              r_is_desc;
  logic          [BEAT_LANES_MAX-1:0]                r_lane_valid;
  // Outputs.
  logic                                              desc_in_valid;
  logic                                              desc_in_ready;
  vtm_rd_desc_t                                      desc_in_data;
  vtm_rd_desc_t                                      desc_out_data;
  logic          [     DescBeatW-1:0]                desc_beat_idx;
  logic                                              tile_load;
  logic          [        NUM_QR-1:0]                tb_valid_q;
  logic          [        NUM_QR-1:0]                tb_valid_d;
  vtm_tb_beat_t                                      tb_beat_q;
  logic          [        AXI_DW-1:0]                tb_data_q;
  logic                                              err_load;
  logic                                              err_valid_q;
  vtm_rd_err_t                                       err_info_q;
  // Rings in flight.

  // R channel input register: RREADY comes from a flop.
  vtm_skid #(
      .WIDTH($bits(vtm_rd_r_t))
  ) u_r_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i),
      .in_ready_o (m_axi_rready_o),
      .in_data_i  ({m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i}),
      .out_valid_o(r_valid),
      .out_ready_i(r_ready),
      .out_data_o (r_beat)
  );

  // Table read by RID (a beat for an ID that is not in flight is a subordinate error: it is
  // consumed and discarded, and the bound checker reports it).
  always_comb begin
    r_burst     = burst_q[r_beat.id];
    r_elem      = elem_q[r_beat.id];
    r_first     = first_q[r_beat.id];
    r_known     = ~free_q[r_beat.id];
    r_beat_err  = r_beat.resp[1];
    r_burst_err = err_q[r_beat.id] | r_beat_err;
    r_is_desc   = (r_burst.dest == FETCH_DESC);
    r_ready     = ~(r_known & r_is_desc & ~desc_in_ready);
    r_fire      = r_valid & r_ready;
  end

  // Lanes of this beat that carry data of the fetch.
  always_comb begin
    for (int unsigned l = 0; l < BEAT_LANES_MAX; l++) begin
      r_lane_valid[l] = (l < Lanes) &&
          (!r_first || (RD_LANE_W'(l) >= r_burst.lane_first)) &&
          (!r_beat.last || (RD_LANE_W'(l) <= r_burst.lane_last));
    end
  end

  // Table writes: a record at allocation, the per-beat state on every beat of the ID.
  always_comb begin
    for (int unsigned i = 0; i < AXI_RD_IDS; i++) begin
      alloc_hit[i] = split_tab_alloc_i && (tab_split_id_o == AXI_RID_W'(i));
      beat_hit[i]  = r_fire && r_known && (r_beat.id == AXI_RID_W'(i));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < AXI_RD_IDS; i++) begin
      if (alloc_hit[i]) begin
        burst_q[i] <= split_tab_burst_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < AXI_RD_IDS; i++) begin
      if (alloc_hit[i]) begin
        elem_q[i]  <= split_tab_burst_i.elem;
        first_q[i] <= 1'b1;
        err_q[i]   <= 1'b0;
      end else if (beat_hit[i]) begin
        elem_q[i]  <= elem_q[i] + ElemStep;
        first_q[i] <= 1'b0;
        err_q[i]   <= r_burst_err;
      end
    end
  end

  // Free IDs: taken at allocation, returned at RLAST. The lowest free ID is offered.
  always_comb begin
    free_d  = (free_q & ~alloc_hit) | (beat_hit & {AXI_RD_IDS{r_beat.last}});
    free_id = '0;
    for (int unsigned i = AXI_RD_IDS; i > 0; i--) begin
      if (free_q[i-1]) begin
        free_id = AXI_RID_W'(i - 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  assign tab_split_id_avail_o = |free_q;
  assign tab_split_id_o       = free_id;

  // Descriptor beats: beat index from the word index of lane 0.
  always_comb begin
    desc_beat_idx                         = r_elem[DescWordW-1:LaneW];
    desc_in_valid                         = r_valid & r_known & r_is_desc;
    desc_in_data.beat.ring                = r_burst.ring;
    desc_in_data.beat.beat                = '0;
    desc_in_data.beat.beat[DescBeatW-1:0] = desc_beat_idx;
    desc_in_data.beat.last                = (desc_beat_idx == DescBeatLast);
    desc_in_data.beat.err                 = r_beat_err;
    desc_in_data.data                     = r_beat.data;
  end

  vtm_skid #(
      .WIDTH($bits(vtm_rd_desc_t))
  ) u_desc_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (desc_in_valid),
      .in_ready_o (desc_in_ready),
      .in_data_i  (desc_in_data),
      .out_valid_o(rd_jm_desc_valid_o),
      .out_ready_i(rd_jm_desc_ready_i),
      .out_data_o (desc_out_data)
  );

  assign rd_jm_desc_beat_o = desc_out_data.beat;
  assign rd_jm_desc_data_o = desc_out_data.data;

  // Tile beats: output register, one valid per engine.
  always_comb begin
    tile_load  = r_fire & r_known & ~r_is_desc;
    tb_valid_d = '0;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      tb_valid_d[e] = tile_load && (r_burst.engine == QR_IDX_W'(e));
    end
    err_load = tile_load & r_beat.last & r_burst_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_valid_q  <= '0;
      err_valid_q <= 1'b0;
    end else begin
      tb_valid_q  <= tb_valid_d;
      err_valid_q <= err_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_load) begin
      tb_beat_q.engine     <= r_burst.engine;
      tb_beat_q.slot       <= r_burst.slot;
      tb_beat_q.elem_lane0 <= r_elem;
      tb_beat_q.lane_valid <= r_lane_valid;
      tb_beat_q.err        <= r_beat_err;
      tb_data_q            <= r_beat.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_load) begin
      err_info_q.ctx  <= r_burst.ctx;
      err_info_q.addr <= r_burst.addr;
    end
  end

  assign rd_tb_valid_o     = tb_valid_q;
  assign rd_tb_beat_o      = tb_beat_q;
  assign rd_tb_data_o      = tb_data_q;
  assign rd_jm_err_valid_o = err_valid_q;
  assign rd_jm_err_o       = err_info_q;

endmodule
