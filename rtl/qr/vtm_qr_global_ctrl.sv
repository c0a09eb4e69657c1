// vtm_qr_global_ctrl: global controller of the QR engine.
// Function: admits a new tile at its first element and reports whether the engine holds any
//   tile. The stages pass tiles to each other in order by themselves (slot offers, loads and
//   done pulses between neighbours); the global controller holds the engine-wide rules: while a
//   direction record waits for qr_rep_ready_i, no first element of a further TILE_H tile that
//   needs a record (group_last = 0) is accepted, so a full direction store stalls the engine
//   (specification, "Emission"); and at most TILES_MAX tiles are inside the engine, so that a
//   tile never queues behind more tiles than the pipeline needs to keep its interval (this
//   bounds the latency of every tile of a stream).
// Latency: combinational admission. Handshakes: none of its own.
module vtm_qr_global_ctrl
  import vtm_pkg::*;
#(
    parameter int unsigned STAGE_SLOTS = 8,
    parameter int unsigned TILES_MAX   = 5
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Header fields of the first element offered to the engine
    input  vtm_tile_kind_e                   in_kind_i,
    input  logic                             in_group_last_i,
    // Record interface state
    input  logic                             rep_valid_i,
    input  logic                             rep_ready_i,
    // Tiles entering (first element taken) and leaving (output controller done)
    input  logic                             tile_in_i,
    input  logic                             tile_out_i,
    // Occupancy of the stages
    input  logic           [STAGE_SLOTS-1:0] stage_busy_i,
    output logic                             admit_o,
    output logic                             busy_o
);

  localparam int unsigned CountW = $clog2(TILES_MAX + 1);

  logic              needs_record;
  logic              record_waits;
  logic              busy_q;
  logic [CountW-1:0] tiles_q;

  assign needs_record = (in_kind_i == TILE_H) && !in_group_last_i;
  assign record_waits = rep_valid_i && !rep_ready_i;
  assign admit_o      = !(needs_record && record_waits) && (tiles_q != CountW'(TILES_MAX));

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
