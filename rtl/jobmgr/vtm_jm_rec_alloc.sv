// vtm_jm_rec_alloc: record entries of the QR engines and the open group of each job context.
// Function: per engine a free-entry bit vector of REC_DEPTH entries and a generation bit per
//   entry. The dispatcher allocates the lowest free entry of the chosen engine with a TILE_H tile
//   that opens a group (group_last = 0); the allocation flips the entry's generation bit and
//   records the group (engine, entry, generation) for the tile's job context, whose TILE_Y tiles
//   take them. The group's last tile closes it: the entry then stays allocated until the
//   distributor reports the group's last vector (dist_jm_rec_free). A context freed with its
//   group still open (abort, read or write error: every dispatched tile has retired then) frees
//   the entry itself, so an entry is never lost.
// Latency: a freed entry can be allocated in the next cycle; the open group is visible to the
//   next tile in the cycle after its TILE_H tile was taken.
// Handshakes: none; allocations, group closes, the distributor's report and the context frees
//   are single-cycle pulses.
// Reset: free vectors, generation bits and open flags reset; the group fields have enables.
module vtm_jm_rec_alloc
  import vtm_pkg::*;
#(
    parameter  int unsigned NUM_QR    = 2,
    parameter  int unsigned REC_DEPTH = 8,
    localparam int unsigned EngIdxW   = (NUM_QR > 1) ? $clog2(NUM_QR) : 1
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Lowest free entry per engine and its next generation
    output logic          [   NUM_QR-1:0]              rec_avail_o,
    output logic          [   NUM_QR-1:0][  REC_W-1:0] rec_idx_o,
    output logic          [   NUM_QR-1:0]              rec_gen_o,
    // Dispatch: a taken tile of context disp_ctx_i; open a group (allocate) or close it
    input  logic                                       disp_open_i,
    input  logic                                       disp_close_i,
    input  logic          [    CTX_W-1:0]              disp_ctx_i,
    input  logic          [  EngIdxW-1:0]              disp_eng_i,
    // Open group per context: engine, entry and generation of its record
    output logic          [CTX_LIMIT-1:0]              grp_open_o,
    output logic          [CTX_LIMIT-1:0][EngIdxW-1:0] grp_eng_o,
    output logic          [CTX_LIMIT-1:0][  REC_W-1:0] grp_rec_o,
    output logic          [CTX_LIMIT-1:0]              grp_gen_o,
    // Frees: the distributor's report, and job contexts freed by their rings
    input  logic                                       dist_jm_rec_free_valid_i,
    input  vtm_rec_free_t                              dist_jm_rec_free_i,
    input  logic          [CTX_LIMIT-1:0]              ctx_free_i
);

  localparam logic [REC_DEPTH-1:0] RecOne = 1;

  if ((REC_DEPTH < 2) || (REC_DEPTH > REC_DEPTH_MAX) || ((REC_DEPTH & (REC_DEPTH - 1)) != 0))
  begin : gen_depth_check
    $error("vtm_jm_rec_alloc: REC_DEPTH must be a power of two, 2..REC_DEPTH_MAX");
  end

  logic [   NUM_QR-1:0][REC_DEPTH-1:0] free_q;
  logic [   NUM_QR-1:0][REC_DEPTH-1:0] free_d;
  logic [   NUM_QR-1:0][REC_DEPTH-1:0] gen_q;
  logic [   NUM_QR-1:0][REC_DEPTH-1:0] gen_d;
  logic [   NUM_QR-1:0][REC_DEPTH-1:0] pick;
  logic [CTX_LIMIT-1:0]                open_q;
  logic [CTX_LIMIT-1:0]                open_d;
  logic [CTX_LIMIT-1:0][  EngIdxW-1:0] eng_q;
  logic [CTX_LIMIT-1:0][    REC_W-1:0] rec_q;
  logic [CTX_LIMIT-1:0]                rgen_q;
  logic [    REC_W-1:0]                disp_rec;
  logic                                disp_gen;

  // Lowest free entry per engine: x & -x, then its index.
  always_comb begin
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      pick[e]        = free_q[e] & (~free_q[e] + RecOne);
      rec_avail_o[e] = (free_q[e] != '0);
      rec_idx_o[e]   = '0;
      rec_gen_o[e]   = 1'b0;
      for (int unsigned i = 0; i < REC_DEPTH; i++) begin
        if (pick[e][i]) begin
          rec_idx_o[e] = rec_idx_o[e] | REC_W'(i);
          rec_gen_o[e] = ~gen_q[e][i];
        end
      end
    end
  end

  // Free vectors: set by the distributor's report and by a context freed with its group open,
  // cleared by the allocation. The three never name the same entry in one cycle: an allocated
  // entry is not free, and an entry is reported by the distributor only for a closed group.
  always_comb begin
    free_d = free_q;
    gen_d  = gen_q;
    if (dist_jm_rec_free_valid_i) begin
      for (int unsigned e = 0; e < NUM_QR; e++) begin
        if (32'(dist_jm_rec_free_i.engine) == e) begin
          free_d[e] = free_d[e] | (RecOne << dist_jm_rec_free_i.rec);
        end
      end
    end
    for (int unsigned c = 0; c < CTX_LIMIT; c++) begin
      if (ctx_free_i[c] && open_q[c]) begin
        for (int unsigned e = 0; e < NUM_QR; e++) begin
          if (32'(eng_q[c]) == e) begin
            free_d[e] = free_d[e] | (RecOne << rec_q[c]);
          end
        end
      end
    end
    if (disp_open_i) begin
      for (int unsigned e = 0; e < NUM_QR; e++) begin
        if (32'(disp_eng_i) == e) begin
          free_d[e] = free_d[e] & ~pick[e];
          gen_d[e]  = gen_q[e] ^ pick[e];
        end
      end
    end
  end

  // Open flag per context: set by the group's TILE_H tile, cleared by its last tile or by the
  // context's free.
  always_comb begin
    open_d = open_q & ~ctx_free_i;
    for (int unsigned c = 0; c < CTX_LIMIT; c++) begin
      if ((disp_open_i || disp_close_i) && (32'(disp_ctx_i) == c)) begin
        open_d[c] = disp_open_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      gen_q  <= '0;
      open_q <= '0;
    end else begin
      free_q <= free_d;
      gen_q  <= gen_d;
      open_q <= open_d;
    end
  end

  // The entry allocated for the dispatched tile's engine.
  always_comb begin
    disp_rec = rec_idx_o[0];
    disp_gen = rec_gen_o[0];
    for (int unsigned e = 1; e < NUM_QR; e++) begin
      if (32'(disp_eng_i) == e) begin
        disp_rec = rec_idx_o[e];
        disp_gen = rec_gen_o[e];
      end
    end
  end

  for (genvar c = 0; c < CTX_LIMIT; c++) begin : gen_grp
    always_ff @(posedge clk_i) begin
      if (disp_open_i && (int'(disp_ctx_i) == c)) begin
        eng_q[c]  <= disp_eng_i;
        rec_q[c]  <= disp_rec;
        rgen_q[c] <= disp_gen;
      end
    end
  end

  assign grp_open_o = open_q;
  assign grp_eng_o  = eng_q;
  assign grp_rec_o  = rec_q;
  assign grp_gen_o  = rgen_q;

endmodule
