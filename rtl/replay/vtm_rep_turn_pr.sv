// vtm_rep_turn_pr: corner turn of the rotation replay from part beats back to row beats,
//   behind a Re pass.
// Function: holds the real part beat of a vector; when the imaginary part beat arrives it
//   sends row 0 (both parts) and then rows 1 .. REP_BEATS-1 on the following cycles, as row
//   beats tagged with their row. pre_o is high in the cycle before row 0 enters the output
//   register, with that vector's entry on pre_rec_o (the next Im pass reads its direction
//   store then).
// Latency: REP_TURN_PR_LAT (2) cycles from the real part beat in the input to row 0 in the
//   output register. The next vector's real part may arrive while rows are still leaving: it
//   overwrites the real-part hold at the edge that reads the last row from it.
// Handshakes: none (the pipeline never stalls); the two part beats of a vector arrive on
//   consecutive cycles.
module vtm_rep_turn_pr
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Part beats in
    input  logic                      in_valid_i,
    input  vtm_rep_tag_t              in_tag_i,
    input  vtm_rep_part_t             in_part_i,
    // Read notice for the direction store of the next Im pass
    output logic                      pre_o,
    output logic          [REC_W-1:0] pre_rec_o,
    // Row beats out, registered
    output logic                      out_valid_o,
    output vtm_rep_tag_t              out_tag_o,
    output vtm_qr_cw_t                out_row_o
);

  localparam logic [REP_BEAT_W-1:0] BeatOne = REP_BEAT_W'(1);

  vtm_rep_part_t                  re_q;
  vtm_qr_w_t     [ REP_BEATS-1:1] im_q;
  logic          [REP_BEAT_W-1:0] next_q;
  logic                           busy_q;
  logic                           re_in;
  logic                           im_in;

  assign re_in = in_valid_i && (in_tag_i.beat == REP_PART_RE);
  assign im_in = in_valid_i && (in_tag_i.beat == REP_PART_IM);

  always_ff @(posedge clk_i) begin
    if (re_in) begin
      re_q <= in_part_i;
    end
    if (im_in) begin
      for (int unsigned r = 1; r < REP_BEATS; r++) begin
        im_q[r] <= in_part_i[r];
      end
    end
  end

  // Row sequencing: next_q is the row the output register takes next while busy_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      busy_q      <= 1'b0;
      next_q      <= '0;
    end else begin
      out_valid_o <= im_in | busy_q;
      if (im_in) begin
        busy_q <= 1'b1;
        next_q <= BeatOne;
      end else if (busy_q) begin
        busy_q <= (next_q != REP_BEAT_LAST);
        next_q <= next_q + BeatOne;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (im_in) begin
      out_tag_o.beat <= '0;
      out_tag_o.rec  <= in_tag_i.rec;
      out_row_o.re   <= re_q[0];
      out_row_o.im   <= in_part_i[0];
    end else if (busy_q) begin
      out_tag_o.beat <= next_q;
      out_row_o.re   <= re_q[next_q];
      out_row_o.im   <= im_q[next_q];
    end
  end

  assign pre_o     = im_in;
  assign pre_rec_o = in_tag_i.rec;

endmodule
