// vtm_qr_global_ctrl: global controller of the QR engine.
// Function: admits a new tile at its first element and reports whether the engine holds any
//   tile. The stages pass tiles to each other in order by themselves (slot offers, loads and
//   done pulses between neighbours); the global controller holds the engine-wide rules: while a
//   direction record waits for qr_rep_ready_i, no first element of a further TILE_H tile that
//   needs a record (group_last = 0) is accepted, so a full direction store stalls the engine
//   (specification, "Emission"); at most TILES_MAX tiles are between their first element taken
//   and their first vector taken; and the first element of a tile comes at least FULL_GAP
//   cycles after that of a full-size tile (NR_MAX x NT_MAX, Y_PER_TILE vectors), about
//   the engine's own period for such tiles. Both bound the latency of every tile of a stream,
//   and neither holds a stream of full-size tiles offered every 40 cycles.
// Latency: combinational admission. Handshakes: none of its own.
module vtm_qr_global_ctrl
  import vtm_pkg::*;
#(
    parameter int unsigned STAGE_SLOTS = 8,
    parameter int unsigned TILES_MAX   = 5,
    parameter int unsigned FULL_GAP    = 39
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Header fields of the first element offered to the engine
    input  vtm_tile_kind_e                   in_kind_i,
    input  logic                             in_group_last_i,
    input  logic           [       NR_W-1:0] in_nr_i,
    input  logic           [       NT_W-1:0] in_nt_i,
    input  logic           [       YT_W-1:0] in_nvec_i,
    // Record interface state
    input  logic                             rep_valid_i,
    input  logic                             rep_ready_i,
    // Tiles entering (first element taken) and leaving (first vector taken)
    input  logic                             tile_in_i,
    input  logic                             tile_out_i,
    // Occupancy of the stages
    input  logic           [STAGE_SLOTS-1:0] stage_busy_i,
    output logic                             admit_o,
    output logic                             busy_o
);

  localparam int unsigned CountW = $clog2(TILES_MAX + 1);
  localparam int unsigned GapW = $clog2(FULL_GAP + 1);

  if ((TILES_MAX < 1) || (FULL_GAP < 2)) begin : gen_param_check
    $error("vtm_qr_global_ctrl: TILES_MAX must be at least 1 and FULL_GAP at least 2");
  end

  logic              needs_record;
  logic              record_waits;
  logic              busy_q;
  logic [CountW-1:0] tiles_q;
  logic              in_full;
  logic [  GapW-1:0] gap_q;

  assign needs_record = (in_kind_i == TILE_H) && !in_group_last_i;
  assign record_waits = rep_valid_i && !rep_ready_i;
  assign in_full      = (in_nr_i == NR_W'(NR_MAX)) && (in_nt_i == NT_W'(NT_MAX))
                        && (in_nvec_i == YT_W'(Y_PER_TILE));
  assign admit_o      = !(needs_record && record_waits) && (tiles_q != CountW'(TILES_MAX))
                        && (gap_q == '0);

  // Cycles until the next first element may be taken after a full-size tile's.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (tile_in_i && in_full) begin
      gap_q <= GapW'(FULL_GAP - 1);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // Tiles inside the engine.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tiles_q <= '0;
    end else if (tile_in_i && !tile_out_i) begin
      tiles_q <= tiles_q + 1'b1;
    end else if (!tile_in_i && tile_out_i) begin
      tiles_q <= tiles_q - 1'b1;
    end
  end

  // Registered occupancy flag (status only).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= |stage_busy_i;
    end
  end

  assign busy_o = busy_q;

endmodule
