// vtm_qr_global_ctrl: global controller of the QR engine.
// Function: admits a new tile at its first element and reports whether the engine holds any
//   tile. The stages pass tiles to each other in order by themselves (loads and done pulses
//   between neighbours); the global controller holds the engine-wide rules: while a direction
//   record waits for qr_rep_ready_i, no first element of a further TILE_H tile that needs a
//   record (group_last = 0) is accepted, so a full direction store stalls the engine
//   (specification, "Emission"); at most TILES_MAX tiles are between their first element taken
//   and their first vector taken; and two rules from the stage schedule (qr_stage_ops: the
//   operations each compute stage issues for a tile of a size), as a stage issues at most one
//   operation per cycle: a tile's first element comes no earlier than the previous tile's
//   largest stage operation count after the previous first element (a tile cannot leave its
//   busiest stage sooner), and only while every compute stage's backlog (the operations of
//   admitted tiles it has not issued yet) is at most BACKLOG_MAX, which bounds the time a new
//   tile waits behind the others in each stage. A stream offered at the engine's interval meets
//   neither bound; a faster one waits at the input instead of inside the engine.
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

  if ((TILES_MAX < 1) || (BACKLOG_MAX + 64 >= 2 ** BacklogW)) begin : gen_param_check
    $error("vtm_qr_global_ctrl: TILES_MAX must be at least 1 and BACKLOG_MAX below 192");
  end

  // Operations per stage and size, index ((nr - 1) NT_MAX + nt - 1) Y_PER_TILE + nvec - 1
  // (sizes with nt > nr never occur and count 0).
  typedef logic [SizeIdx-1:0][OpsW-1:0] ops_table_t;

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

  localparam ops_table_t GapTable = gap_table();

  logic                            needs_record;
  logic                            record_waits;
  logic                            busy_q;
  logic [CountW-1:0]               tiles_q;
  logic [  IdxW-1:0]               in_idx;
  logic [       2:0][BacklogW-1:0] backlog_q;
  logic [       2:0]               backlog_ok;
  logic [  OpsW-1:0]               gap_q;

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

  assign admit_o = !(needs_record && record_waits) && (tiles_q != CountW'(TILES_MAX))
                   && (&backlog_ok) && (gap_q == '0);

  // Cycles until the next first element may be taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (tile_in_i) begin
      gap_q <= (GapTable[in_idx] > OpsW'(1'b1)) ? GapTable[in_idx] - OpsW'(1'b1) : '0;
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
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
