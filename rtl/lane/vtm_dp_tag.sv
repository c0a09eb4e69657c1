// vtm_dp_tag: tag-discarded-paths block of one DP level (the thesis, section 4.4.3, Fig. 4.13,
//   Fig. 4.14).
// Function: examines the level's discarded paths DP_l one per cycle, in key order, against the
//   vector's bit-occurrence table: a path is chosen when one of its bits has a value v whose
//   flag is clear; a chosen path sets the flags of all its bits (the next path sees them) and is
//   passed on; a path that is not chosen is dropped. The table is loaded from the token with
//   the vector's first path (no idle cycle between vectors).
// Latency: combinational from the token and path heads to the output.
// Throughput: one discarded path per cycle; a vector without discarded paths takes one cycle.
// Handshakes: valid/ready. The output carries at most one path per transfer (valid = 2'b01,
//   or 2'b00 on the vector's last transfer when its last path is not chosen); each vector ends
//   with one transfer with last = 1.
module vtm_dp_tag
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
#(
    parameter int unsigned ROW = 0  // complex row of the level: no path decides a layer below
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // Bit-occurrence table and |DP_l| of each vector
    input  logic         tok_valid_i,
    output logic         tok_ready_o,
    input  vtm_dp_tok_t  tok_i,
    // Discarded paths of the level, tok_i.dp_cnt per vector
    input  logic         dp_valid_i,
    output logic         dp_ready_o,
    input  logic         dp_last_i,
    input  vtm_path_t    dp_path_i,
    // Chosen paths, appended to the vector's list
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output vtm_dp_pair_t out_o
);

  logic     first_q;  // the next discarded path is the first of its vector
  vtm_occ_t tab_q;
  vtm_occ_t tab;
  vtm_occ_t occ;
  logic     none;  // the vector has no discarded path
  logic     chosen;
  logic     emit;  // this path produces an output transfer
  logic     step;  // this cycle's path (or empty vector) is done

  if (ROW >= NT_MAX) begin : gen_row_check
    $error("vtm_dp_tag: ROW must be below NT_MAX");
  end

  assign none   = (tok_i.dp_cnt == '0);
  assign tab    = occ_live(first_q ? tok_i.occ : tab_q, ROW);
  assign occ    = occ_live(path_occ(dp_path_i.sym, tok_i.mlog), ROW);
  assign chosen = |(occ & ~tab);
  assign emit   = chosen | dp_last_i;

  always_comb begin
    out_o         = '0;
    out_o.vid     = tok_i.vid;
    out_o.last    = none | dp_last_i;
    out_o.valid   = {1'b0, ~none & chosen};
    out_o.path[0] = dp_path_i;
    if (!tok_valid_i) begin
      out_valid_o = 1'b0;
      step        = 1'b0;
    end else if (none) begin
      out_valid_o = 1'b1;
      step        = out_ready_i;
    end else begin
      out_valid_o = dp_valid_i & emit;
      step        = dp_valid_i & (~emit | out_ready_i);
    end
  end

  assign dp_ready_o  = tok_valid_i & ~none & step;
  assign tok_ready_o = step & (none | dp_last_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (dp_ready_o) begin
      first_q <= dp_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dp_ready_o) begin
      tab_q <= chosen ? (tab | occ) : tab;
    end
  end

endmodule
