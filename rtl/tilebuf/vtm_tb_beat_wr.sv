// vtm_tb_beat_wr: write side of the tile buffer.
// Function: registers each read-data beat, then steers its valid lanes to the element banks of
//   the addressed slot. Element e of a slot lives in bank e mod LANES at address e / LANES, so the
//   LANES consecutive elements of one beat, aligned or not, fall into LANES different banks and
//   each bank is written at most once per beat (no write mask). Also reports per beat the slot,
//   the number of valid lanes and the error flag for the fill tracking.
// Latency: the banks are written in the cycle after the beat is presented (one input register);
//   the fill report comes in the same cycle as the bank writes.
// Handshakes: none; a beat is always accepted (rd_tb_valid_i is a single-cycle qualifier).
module vtm_tb_beat_wr
  import vtm_pkg::*;
#(
    parameter  int unsigned AXI_DW = 128,
    parameter  int unsigned SLOTS  = 2,
    localparam int unsigned Lanes  = AXI_DW / 32,
    localparam int unsigned LaneW  = (Lanes > 1) ? $clog2(Lanes) : 1,
    localparam int unsigned BankAw = $clog2(TB_SLOT_ELEMS / Lanes),
    localparam int unsigned CountW = $clog2(Lanes + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Read DMA beats
    input  logic                                     rd_tb_valid_i,
    input  vtm_tb_beat_t                             rd_tb_beat_i,
    input  logic         [   AXI_DW-1:0]             rd_tb_data_i,
    // Bank write ports: one enable per slot and bank, address and data per bank
    output logic         [    SLOTS-1:0][ Lanes-1:0] wr_bank_we_o,
    output logic         [    Lanes-1:0][BankAw-1:0] wr_bank_addr_o,
    output vtm_sample_t  [    Lanes-1:0]             wr_bank_data_o,
    // Fill report of the beat being written
    output logic                                     wr_fill_valid_o,
    output logic         [TB_SLOT_W-1:0]             wr_fill_slot_o,
    output logic         [   CountW-1:0]             wr_fill_count_o,
    output logic                                     wr_fill_err_o
);

  localparam int unsigned ElemHiW = TB_ELEM_W - LaneW;

  if ((AXI_DW % 32) != 0 || AXI_DW > AXI_DW_MAX || Lanes < 2 || (Lanes & (Lanes - 1)) != 0)
  begin : gen_dw_check
    $error("vtm_tb_beat_wr: AXI_DW must be 64 or 128");
  end
  if ((TB_SLOT_ELEMS % Lanes) != 0) begin : gen_slot_check
    $error("vtm_tb_beat_wr: TB_SLOT_ELEMS must be a multiple of the beat lanes");
  end

  typedef vtm_sample_t [Lanes-1:0] vtm_tb_lanes_t;

  // Registered beat: the valid flag is control (reset), the payload is datapath (enable only).
  logic                        beat_valid_q;
  logic        [TB_SLOT_W-1:0] beat_slot_q;
  logic        [TB_ELEM_W-1:0] beat_elem0_q;
  logic        [    Lanes-1:0] beat_lane_valid_q;
  logic                        beat_err_q;
  vtm_sample_t [    Lanes-1:0] beat_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= rd_tb_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_tb_valid_i) begin
      beat_slot_q       <= rd_tb_beat_i.slot;
      beat_elem0_q      <= rd_tb_beat_i.elem_lane0;
      beat_lane_valid_q <= rd_tb_beat_i.lane_valid[Lanes-1:0];
      beat_err_q        <= rd_tb_beat_i.err;
      beat_data_q       <= vtm_tb_lanes_t'(rd_tb_data_i);
    end
  end

  // Bank b takes lane j = (b - elem0) mod Lanes; its element is elem0 + j, whose bank address is
  // the high part of elem0, plus one when b lies below the low part of elem0 (wrap to the next
  // row of banks).
  logic [  LaneW-1:0] elem0_lo;
  logic [ElemHiW-1:0] elem0_hi;

  assign elem0_lo = beat_elem0_q[LaneW-1:0];
  assign elem0_hi = beat_elem0_q[TB_ELEM_W-1:LaneW];

  always_comb begin
    for (int unsigned b = 0; b < Lanes; b++) begin
      logic [  LaneW-1:0] lane;
      logic [ElemHiW-1:0] row;
      lane = LaneW'(b) - elem0_lo;
      row = elem0_hi + ElemHiW'(LaneW'(b) < elem0_lo);
      wr_bank_addr_o[b] = row[BankAw-1:0];
      wr_bank_data_o[b] = beat_data_q[lane];
      for (int unsigned s = 0; s < SLOTS; s++) begin
        wr_bank_we_o[s][b] = beat_valid_q && beat_lane_valid_q[lane]
                             && (beat_slot_q == TB_SLOT_W'(s));
      end
    end
  end

  // Number of elements the beat brings into its slot.
  always_comb begin
    wr_fill_count_o = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      wr_fill_count_o = wr_fill_count_o + CountW'(beat_lane_valid_q[j]);
    end
  end

  // The beat's engine field was used by the read DMA to route it here; lanes above the bus
  // width do not exist.
  logic unused_beat_fields;
  if (Lanes < BEAT_LANES_MAX) begin : gen_unused_lanes
    assign unused_beat_fields = ^{
      rd_tb_beat_i.engine, rd_tb_beat_i.lane_valid[BEAT_LANES_MAX-1:Lanes]
    };
  end else begin : gen_unused_engine
    assign unused_beat_fields = ^rd_tb_beat_i.engine;
  end

  assign wr_fill_valid_o = beat_valid_q;
  assign wr_fill_slot_o  = beat_slot_q;
  assign wr_fill_err_o   = beat_err_q;

endmodule
