// vtm_qr_global_ctrl: global controller of the QR engine.
// Function: admits a tile at its first element; reports whether the engine holds any tile. A
//   first element needing a direction record (TILE_H, group_last = 0) waits while a record waits
//   for qr_rep_ready_i (specification, "Emission"); at most TILES_MAX tiles are inside (first
//   element to first vector taken); first elements are spaced by at least the previous tile's
//   largest stage operation count (qr_stage_ops) and ceil(L_k / TILES_MAX) for every tile k
//   inside, L_k the latency bound of k's size (LatMeas: measured, plus margin, at most LatMax).
// Bound: let each tile n leave before a_n + L_n (a_n: its first element) unless it waits behind
//   tile n - 1 (tiles leave in order). Then the count never holds a tile: by induction tile
//   n - 1 has left before tile n + 4 arrives, and while n is inside each of the five spacings
//   after a_n is at least ceil(L_n / TILES_MAX), so tile n + TILES_MAX comes at a_n + L_n or
//   later. Every spacing is at most IntervalMax = ceil(LatMax / TILES_MAX) = 40 cycles, the
//   engine's interval. Backlog: per compute stage, the operations of admitted tiles not issued
//   yet; a tile waits while one is above BACKLOG_MAX (which bounds its wait inside), but never
//   beyond IntervalMax after the previous first element, so no rule here holds a tile offered
//   at the interval. A stage owes operations only to tiles inside: the count bounds it too.
// Latency: combinational admission. Handshakes: none of its own.
module vtm_qr_global_ctrl
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter int unsigned STAGE_SLOTS = 8,
    parameter int unsigned TILES_MAX   = 5,
    parameter int unsigned BACKLOG_MAX = 40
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
    // Operations issued by S2, S3, S4 (index 0, 1, 2)
    input  logic           [            2:0] stage_issue_i,
    // Occupancy of the stages
    input  logic           [STAGE_SLOTS-1:0] stage_busy_i,
    output logic                             admit_o,
    output logic                             busy_o
);

  localparam int unsigned CountW = $clog2(TILES_MAX + 1);
  localparam int unsigned OpsW = 7;  // operations of one tile in one stage: at most 36
  localparam int unsigned BacklogW = OpsW + 1;
  localparam int unsigned SizeIdx = NR_MAX * NT_MAX * Y_PER_TILE;
  localparam int unsigned IdxW = $clog2(SizeIdx);
  // Latency target (first element taken to first vector valid, specification) and the spacing
  // that fits TILES_MAX tiles in it: the engine's interval.
  localparam int unsigned LatMax = 200;
  localparam int unsigned IntervalMax = (LatMax + TILES_MAX - 1) / TILES_MAX;
  // Margin added to each measured latency below.
  localparam int unsigned LatMargin = 24;
  // Latency of a tile in a stream of its own size, cycles, [NR - 1][NT - 1][one y, more y]:
  // the largest that make run-tb_qr_perf (seed 205) printed for the back-to-back streams and
  // the single tiles, on the RTL with the earlier spacing rule (the largest stage operation
  // count alone, first elements closer than now, so the figures are high). Measured, not
  // derived from the schedule: LatMargin and the count rule cover a tile that exceeds them.
  localparam int unsigned LatMeas[NR_MAX][NT_MAX][2] = '{
      '{'{48, 64}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{59, 64}, '{81, 97}, '{0, 0}, '{0, 0}},
      '{'{74, 67}, '{97, 109}, '{129, 149}, '{0, 0}},
      '{'{63, 74}, '{120, 156}, '{147, 179}, '{167, 196}}
  };

  if ((TILES_MAX < 2) || (BACKLOG_MAX + 64 >= 2 ** BacklogW)) begin : gen_param_check
    $error("vtm_qr_global_ctrl: TILES_MAX must be at least 2 and BACKLOG_MAX below 192");
  end
  if ((NR_MAX != 4) || (NT_MAX != 4)) begin : gen_size_check
    $error("vtm_qr_global_ctrl: LatMeas is written for NR_MAX = NT_MAX = 4");
  end

  // Per-size tables, index ((nr - 1) NT_MAX + nt - 1) Y_PER_TILE + nvec - 1 (sizes with
  // nt > nr never occur and count 0).
  typedef logic [SizeIdx-1:0][OpsW-1:0] ops_table_t;

  // Operations of stage s per size.
  function automatic ops_table_t ops_table(input vtm_qr_stage_e s);
    ops_table_t t;
    t = '0;
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        for (int unsigned v = 1; v <= Y_PER_TILE; v++) begin
          t[((nr-1)*NT_MAX+nt-1)*Y_PER_TILE+v-1] = OpsW'(qr_stage_ops(s, nr, nt, v));
        end
      end
    end
    return t;
  endfunction

  localparam ops_table_t [2:0] OpsTable = '{ops_table(QR_S4), ops_table(QR_S3), ops_table(QR_S2)};

  // Largest stage operation count per size.
  function automatic ops_table_t gap_table();
    ops_table_t t;
    for (int unsigned i = 0; i < SizeIdx; i++) begin
      t[i] = OpsTable[0][i];
      for (int unsigned s = 1; s < 3; s++) begin
        if (OpsTable[s][i] > t[i]) begin
          t[i] = OpsTable[s][i];
        end
      end
    end
    return t;
  endfunction

  // ceil(L / TILES_MAX) per size, L = min(measured latency + LatMargin, LatMax); the measured
  // figure with more than one y serves every nvec above one.
  function automatic ops_table_t lat_space_table();
    ops_table_t  t;
    int unsigned lat;
    t = '0;
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        for (int unsigned v = 1; v <= Y_PER_TILE; v++) begin
          lat = LatMeas[nr-1][nt-1][(v>1)?1 : 0] + LatMargin;
          lat = (lat > LatMax) ? LatMax : lat;
          t[((nr-1)*NT_MAX+nt-1)*Y_PER_TILE+v-1] = OpsW'((lat + TILES_MAX - 1) / TILES_MAX);
        end
      end
    end
    return t;
  endfunction

  localparam ops_table_t GapTable = gap_table();
  localparam ops_table_t LatSpaceTable = lat_space_table();

  for (genvar i = 0; i < SizeIdx; i++) begin : gen_space_check
    if ((GapTable[i] > OpsW'(IntervalMax)) || (LatSpaceTable[i] > OpsW'(IntervalMax)))
    begin : gen_err
      $error("vtm_qr_global_ctrl: a spacing exceeds the engine's interval");
    end
  end

  logic                               needs_record;
  logic                               record_waits;
  logic                               busy_q;
  logic [   CountW-1:0]               tiles_q;
  logic [     IdxW-1:0]               in_idx;
  logic [          2:0][BacklogW-1:0] backlog_q;
  logic [          2:0]               backlog_ok;
  logic [     OpsW-1:0]               gap_q;
  logic [     OpsW-1:0]               interval_q;
  // Latency spacing of the last TILES_MAX - 1 tiles admitted, entry 0 the latest; the tiles
  // inside are the latest tiles_q of them (tiles leave in order).
  logic [TILES_MAX-2:0][    OpsW-1:0] lat_space_q;
  logic [     OpsW-1:0]               space_inside;
  logic [     OpsW-1:0]               space_in;

  assign needs_record = (in_kind_i == TILE_H) && !in_group_last_i;
  assign record_waits = rep_valid_i && !rep_ready_i;
  // Size index of the offered tile (header fields are 1-based; the tile's legality is checked
  // at the engine's ports).
  assign in_idx = (IdxW'(in_nr_i - 1'b1) * IdxW'(NT_MAX) + IdxW'(in_nt_i - 1'b1))
                  * IdxW'(Y_PER_TILE) + IdxW'(in_nvec_i - 1'b1);

  always_comb begin
    for (int unsigned s = 0; s < 3; s++) begin
      backlog_ok[s] = (backlog_q[s] <= BacklogW'(BACKLOG_MAX));
    end
  end

  // The backlog rule holds a tile only until IntervalMax cycles after the previous first
  // element (interval_q), so it never stretches the spacing beyond the engine's interval.
  assign admit_o = !(needs_record && record_waits) && (tiles_q != CountW'(TILES_MAX))
                   && (gap_q == '0) && ((&backlog_ok) || (interval_q == '0));

  // Largest latency spacing of the tiles inside (before the one entering now).
  always_comb begin
    space_inside = '0;
    for (int unsigned k = 0; k < TILES_MAX - 1; k++) begin
      if ((CountW'(k) < tiles_q) && (lat_space_q[k] > space_inside)) begin
        space_inside = lat_space_q[k];
      end
    end
  end

  // Spacing after the tile entering now: its largest stage operation count, its own latency
  // spacing and that of every tile inside.
  always_comb begin
    space_in = GapTable[in_idx];
    if (LatSpaceTable[in_idx] > space_in) begin
      space_in = LatSpaceTable[in_idx];
    end
    if (space_inside > space_in) begin
      space_in = space_inside;
    end
  end

  // Cycles until the next first element may be taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (tile_in_i) begin
      gap_q <= (space_in > OpsW'(1'b1)) ? space_in - OpsW'(1'b1) : '0;
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // Cycles until IntervalMax after the previous first element.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= '0;
    end else if (tile_in_i) begin
      interval_q <= OpsW'(IntervalMax - 1);
    end else if (interval_q != '0) begin
      interval_q <= interval_q - 1'b1;
    end
  end

  // Latency spacings of the latest tiles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_space_q <= '0;
    end else if (tile_in_i) begin
      lat_space_q[0] <= LatSpaceTable[in_idx];
      for (int unsigned k = 1; k < TILES_MAX - 1; k++) begin
        lat_space_q[k] <= lat_space_q[k-1];
      end
    end
  end

  // Backlog of each compute stage: the admitted tile's operations in, one per issue out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
    end else begin
      for (int unsigned s = 0; s < 3; s++) begin
        backlog_q[s] <= backlog_q[s]
                        + (tile_in_i ? BacklogW'(OpsTable[s][in_idx]) : BacklogW'(0))
                        - BacklogW'(stage_issue_i[s]);
      end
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
