// vtm_rep_turn_pr: corner turn of the rotation replay from part beats back to row beats, behind
//   a Re pass; the pass's first row is final and leaves for the z stage here.
// Function: holds the real part beat of a vector; in the cycle its imaginary part beat arrives
//   it presents row FIRST - 1 (both parts, the row the pass finished) on fin_*, and sends rows
//   FIRST .. REP_BEATS-1 on the following cycles as row beats tagged with their row. pre_o is
//   high in the cycle before row FIRST enters the output register, with that vector's entry on
//   pre_rec_o.
// Latency: REP_TURN_OUT_LAT (2) cycles from the real part beat in to row FIRST in the output
//   register; fin_* one cycle after the real part beat, combinational. The next vector's real
//   part arrives at least three cycles after this one's imaginary part, after the last row has
//   been read from the hold.
// Handshakes: none (the pipeline never stalls); the two part beats of a vector arrive on
//   consecutive cycles.
module vtm_rep_turn_pr
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter int unsigned FIRST = 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Part beats in
    input  logic                      in_valid_i,
    input  vtm_rep_tag_t              in_tag_i,
    input  vtm_rep_part_t             in_part_i,
    // The finished row, to the z stage
    output logic                      fin_valid_o,
    output logic          [REC_W-1:0] fin_rec_o,
    output vtm_qr_cw_t                fin_row_o,
    // Read notice for the direction store of the next pass
    output logic                      pre_o,
    output logic          [REC_W-1:0] pre_rec_o,
    // Row beats out, registered
    output logic                      out_valid_o,
    output vtm_rep_tag_t              out_tag_o,
    output vtm_qr_cw_t                out_row_o
);

  localparam logic [REP_BEAT_W-1:0] BeatOne = REP_BEAT_W'(1);
  localparam logic [REP_BEAT_W-1:0] BeatFirst = REP_BEAT_W'(FIRST);

  if ((FIRST < 1) || (FIRST >= REP_BEATS)) begin : gen_first_check
    $error("vtm_rep_turn_pr: FIRST must be 1 .. REP_BEATS-1");
  end

  vtm_qr_w_t [REP_BEATS-1:FIRST-1] re_q;
  vtm_qr_w_t [  REP_BEATS-1:FIRST] im_q;
  logic      [     REP_BEAT_W-1:0] next_q;
  logic                            busy_q;
  logic                            re_in;
  logic                            im_in;

  assign re_in = in_valid_i && (in_tag_i.beat == REP_PART_RE);
  assign im_in = in_valid_i && (in_tag_i.beat == REP_PART_IM);

  always_ff @(posedge clk_i) begin
    if (re_in) begin
      for (int unsigned r = FIRST - 1; r < REP_BEATS; r++) begin
        re_q[r] <= in_part_i[r];
      end
    end
    if (im_in) begin
      for (int unsigned r = FIRST; r < REP_BEATS; r++) begin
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
        busy_q <= (BeatFirst != REP_BEAT_LAST);
        next_q <= BeatFirst + BeatOne;
      end else if (busy_q) begin
        busy_q <= (next_q != REP_BEAT_LAST);
        next_q <= next_q + BeatOne;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (im_in) begin
      out_tag_o.beat <= BeatFirst;
      out_tag_o.rec  <= in_tag_i.rec;
      out_tag_o.sel  <= 1'b0;
      out_row_o.re   <= re_q[FIRST];
      out_row_o.im   <= in_part_i[FIRST];
    end else if (busy_q) begin
      out_tag_o.beat <= next_q;
      out_row_o.re   <= re_q[next_q];
      out_row_o.im   <= im_q[next_q];
    end
  end

  assign fin_valid_o  = im_in;
  assign fin_rec_o    = in_tag_i.rec;
  assign fin_row_o.re = re_q[FIRST-1];
  assign fin_row_o.im = in_part_i[FIRST-1];
  assign pre_o        = im_in;
  assign pre_rec_o    = in_tag_i.rec;

  // Rows below FIRST - 1 are final already; the beat's pass flag is the processor's own.
  logic unused_turn_pr;
  assign unused_turn_pr = ^{in_part_i, in_tag_i.sel};

endmodule
