// vtm_jm_bw_bucket: token bucket of one ring (bandwidth regulation).
// Function: counts AXI data beats in a level of BW_BURST_W whole and BW_FRAC_W fraction bits.
//   While regulation is on the level gains RATE / 2^16 beats per cycle up to BURST, and the
//   ring's dispatched items are charged: a tile its cost (sum of the parts the tile generator
//   computed), a descriptor read 64 / (AXI_DW / 8) beats. A tile is eligible when the level
//   is at least its cost; a descriptor read when the level is at least its cost plus the
//   largest tile cost (a tile of the ring may be charged in the same cycle). Off: the level is
//   held at BURST and everything is eligible, with no added cycle.
// Latency: EN and RATE are registered once, BURST caps the next level directly (a write applies
//   within 2 cycles of vtm_regs changing it, and the level is never above the BURST register);
//   a charge reaches the level one cycle after the take; an offered item's eligibility is
//   registered: a regulated ring's tile (tile_wait_o meanwhile) and descriptor request can go
//   from their second offered cycle.
// Handshakes: tile_take_i and desc_take_i are the dispatcher's and the descriptor arbiter's
//   takes (pulses); the outputs are levels. Nothing here holds an item already taken.
// Ordering: the level never goes negative: a tile is judged against the level less the charges
//   of the previous cycle, tile takes are at least three cycles apart, the descriptor's margin
//   covers one tile around it; a lower BURST clamps the level to at least BW_BURST_MIN.
// Reset: configuration copy, level, charges and flags reset (regulation off, level full).
module vtm_jm_bw_bucket
  import vtm_pkg::*;
  import vtm_jm_pkg::*;
#(
    parameter int unsigned AXI_DW = 128
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Ring configuration from the register file (levels)
    input  logic                  cfg_en_i,
    input  logic [ BW_RATE_W-1:0] cfg_rate_i,
    input  logic [BW_BURST_W-1:0] cfg_burst_i,
    // The ring's offered tile, its cost parts, and its take by the dispatcher
    input  logic                  tile_valid_i,
    input  logic [ BW_PART_W-1:0] tile_bw_h_i,
    input  logic [ BW_PART_W-1:0] tile_bw_y_i,
    input  logic [ BW_PART_W-1:0] tile_bw_llr_i,
    input  logic                  tile_bw_status_i,
    input  logic                  tile_take_i,
    // The ring's descriptor request and its take by the descriptor arbiter
    input  logic                  desc_req_i,
    input  logic                  desc_take_i,
    // Eligibility toward the dispatcher and the descriptor arbiter
    output logic                  tile_ok_o,
    output logic                  tile_wait_o,
    output logic                  desc_ok_o,
    // Status: the ring has an item and too few tokens for it (registered); the level
    output logic                  throttled_o,
    output logic [BW_LEVEL_W-1:0] level_o
);

  localparam int unsigned LgBeat = $clog2(AXI_DW / 8);
  localparam int unsigned DescCost = DESC_BYTES / (AXI_DW / 8);
  // Largest tile cost: H at the worst 4-byte offset, y as per-vector fetches (the run of the
  // same bytes is never more), LLR bytes at the worst byte offset, the status write.
  localparam int unsigned HMax = vtm_bw_beats_max(4 * NR_MAX * NT_MAX, LgBeat, 2);
  localparam int unsigned YVecMax = Y_PER_TILE * vtm_bw_beats_max(4 * NR_MAX, LgBeat, 2);
  localparam int unsigned YRunMax = vtm_bw_beats_max(4 * NR_MAX * Y_PER_TILE, LgBeat, 2);
  localparam int unsigned LlrMax = vtm_bw_beats_max(Y_PER_TILE * LLR_PER_VEC_MAX, LgBeat, 0);
  localparam int unsigned TileCostMax = HMax + ((YVecMax > YRunMax) ? YVecMax : YRunMax) +
      LlrMax + 1;
  localparam int unsigned DescThr = DescCost + TileCostMax;
  localparam int unsigned SumW = BW_BURST_W + 2;  // signed sum of the whole beats

  localparam logic [BW_COST_W-1:0] DescCostC = BW_COST_W'(DescCost);
  localparam logic [BW_BURST_W-1:0] DescThrC = BW_BURST_W'(DescThr);
  localparam logic [BW_BURST_W-1:0] BurstReset = BW_BURST_W'(BW_BURST_RESET);

  if (AXI_DW != 64 && AXI_DW != 128) begin : gen_dw_check
    $error("vtm_jm_bw_bucket: AXI_DW must be 64 or 128");
  end
  if (BW_LEVEL_W != BW_BURST_W + BW_FRAC_W) begin : gen_level_check
    $error("vtm_jm_bw_bucket: BW_LEVEL_W must be BW_BURST_W + BW_FRAC_W");
  end
  if (BW_RATE_W != BW_FRAC_W + 1 || BW_RATE_MAX != (1 << BW_FRAC_W)) begin : gen_rate_check
    $error("vtm_jm_bw_bucket: RATE must be Q1.BW_FRAC_W with 1.0 as its largest value");
  end
  if (HMax >= (1 << BW_PART_W) || YVecMax >= (1 << BW_PART_W) || YRunMax >= (1 << BW_PART_W) ||
      LlrMax >= (1 << BW_PART_W)) begin : gen_part_check
    $error("vtm_jm_bw_bucket: a tile cost part does not fit BW_PART_W bits");
  end
  if (DescThr >= (1 << BW_COST_W)) begin : gen_cost_check
    $error("vtm_jm_bw_bucket: the descriptor threshold does not fit BW_COST_W bits");
  end
  if (BW_BURST_MIN < DescThr || BW_BURST_RESET < BW_BURST_MIN) begin : gen_burst_check
    $error("vtm_jm_bw_bucket: BW_BURST_MIN must cover a descriptor read plus the largest tile");
  end

  // Configuration copy (BURST is a register of vtm_regs and caps the next level as it is).
  logic                         en_q;
  logic        [ BW_RATE_W-1:0] rate_q;
  // Level: whole beats, fraction, and the fraction's carry of the previous cycle.
  logic        [BW_BURST_W-1:0] int_q;
  logic        [BW_BURST_W-1:0] int_d;
  logic        [ BW_FRAC_W-1:0] frac_q;
  logic        [ BW_FRAC_W-1:0] frac_d;
  logic                         carry_q;
  logic                         carry_d;
  logic        [   BW_FRAC_W:0] frac_sum;
  logic signed [      SumW-1:0] int_sum;
  // Charges taken in the previous cycle.
  logic        [ BW_COST_W-1:0] pend_tile_q;
  logic                         pend_desc_q;
  // Offered items.
  logic        [ BW_COST_W-1:0] tile_cost;
  logic                         tile_open;
  logic                         desc_open;
  logic                         tile_known_q;
  logic                         tile_elig_q;
  logic                         desc_elig_q;
  logic                         throttled_q;
  logic                         throttled_d;
  logic signed [      SumW-1:0] avail;
  logic signed [      SumW-1:0] cap_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q   <= 1'b0;
      rate_q <= '0;
    end else begin
      en_q   <= cfg_en_i;
      rate_q <= cfg_rate_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Level. The fraction's carry is added to the whole beats one cycle later (a delay, never a
  // loss); the charges of the previous cycle are subtracted; the sum is capped at BURST, where
  // the fraction is dropped (a full bucket holds exactly BURST). Off, the bucket is held full.
  // ---------------------------------------------------------------------------------------------
  assign frac_sum = {1'b0, frac_q} + {1'b0, rate_q[BW_FRAC_W-1:0]};
  assign int_sum = $signed(
      {2'b00, int_q}
  ) + $signed(
      SumW'(carry_q)
  ) + $signed(
      SumW'(rate_q[BW_FRAC_W])
  ) - $signed(
      SumW'(pend_tile_q)
  ) - $signed(
      pend_desc_q ? SumW'(DescCostC) : SumW'(0)
  );

  assign cap_sum = int_sum + $signed(SumW'(frac_sum[BW_FRAC_W]));

  always_comb begin
    int_d   = int_sum[BW_BURST_W-1:0];
    frac_d  = frac_sum[BW_FRAC_W-1:0];
    carry_d = frac_sum[BW_FRAC_W];
    // The cap counts the fraction's carry of this cycle, so the level never exceeds BURST.
    if (!en_q || (cap_sum >= $signed({2'b00, cfg_burst_i}))) begin
      int_d   = cfg_burst_i;
      frac_d  = '0;
      carry_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_q       <= BurstReset;
      frac_q      <= '0;
      carry_q     <= 1'b0;
      pend_tile_q <= '0;
      pend_desc_q <= 1'b0;
    end else begin
      int_q       <= int_d;
      frac_q      <= frac_d;
      carry_q     <= carry_d;
      pend_tile_q <= (tile_take_i && en_q) ? tile_cost : '0;
      pend_desc_q <= desc_take_i & en_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Eligibility, registered from the level. An item counts from its first offered cycle until
  // it is taken; a descriptor request is not looked at in the cycle after its take (its charge
  // is not yet in the level).
  // ---------------------------------------------------------------------------------------------
  assign tile_cost = BW_COST_W'(tile_bw_h_i) + BW_COST_W'(tile_bw_y_i) +
      BW_COST_W'(tile_bw_llr_i) + BW_COST_W'(tile_bw_status_i);
  assign tile_open = tile_valid_i & ~tile_take_i;
  assign desc_open = desc_req_i & ~desc_take_i & ~pend_desc_q;
  // Tokens left once the charges taken in the previous cycle are in the level: a tile offered
  // right after a descriptor read (or another tile) is judged against them, never against a
  // level that does not hold those charges yet.
  assign avail = $signed(
      {2'b00, int_q}
  ) - $signed(
      SumW'(pend_tile_q)
  ) - $signed(
      pend_desc_q ? SumW'(DescCostC) : SumW'(0)
  );
  assign throttled_d = en_q & ((tile_open & (avail < $signed(
      SumW'(tile_cost)
  ))) | (desc_open & (int_q < DescThrC)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_known_q <= 1'b0;
      tile_elig_q  <= 1'b0;
      desc_elig_q  <= 1'b0;
      throttled_q  <= 1'b0;
    end else begin
      tile_known_q <= tile_open;
      tile_elig_q  <= tile_open & (avail >= $signed(SumW'(tile_cost)));
      desc_elig_q  <= desc_open & (int_q >= DescThrC);
      throttled_q  <= throttled_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------------------------------
  assign tile_ok_o   = ~en_q | tile_elig_q;
  assign tile_wait_o = en_q & tile_valid_i & ~tile_known_q;
  assign desc_ok_o   = ~en_q | desc_elig_q;
  assign throttled_o = throttled_q;
  assign level_o     = {int_q, frac_q};

endmodule
