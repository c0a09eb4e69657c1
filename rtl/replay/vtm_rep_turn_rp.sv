// vtm_rep_turn_rp: corner turn of the rotation replay from row beats to part beats, in front of
//   a Re pass on rows FIRST .. REP_BEATS-1.
// Function: gathers the row beats FIRST .. REP_BEATS-1 of a vector (complex W words, row r in
//   a beat tagged r, on consecutive cycles); when the last row arrives it sends the real parts
//   of those rows as part beat REP_PART_RE, and in the next cycle the imaginary parts as part
//   beat REP_PART_IM (the words of rows below FIRST are 0). pre_o is high in the cycle before
//   the real part beat enters the output register, with that vector's entry on pre_rec_o.
// Latency: REP_TURN_IN_LAT (1) cycle from the last row in to the real part beat in the output
//   register. The next vector may start right behind: the gather registers are read for the
//   imaginary part beat at the edge where the next vector's first row may overwrite the first
//   of them; only the last row's imaginary part has a hold of its own.
// Handshakes: none (the pipeline never stalls).
module vtm_rep_turn_rp
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter int unsigned FIRST = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Row beats in
    input  logic                      in_valid_i,
    input  vtm_rep_tag_t              in_tag_i,
    input  vtm_qr_cw_t                in_row_i,
    // Read notice for the direction store of the Re pass
    output logic                      pre_o,
    output logic          [REC_W-1:0] pre_rec_o,
    // Part beats out, registered
    output logic                      out_valid_o,
    output vtm_rep_tag_t              out_tag_o,
    output vtm_rep_part_t             out_part_o
);

  if (FIRST + 1 >= REP_BEATS) begin : gen_first_check
    $error("vtm_rep_turn_rp: FIRST must leave at least two rows");
  end

  vtm_qr_cw_t    [REP_BEATS-2:FIRST] gather_q;
  vtm_qr_w_t                         im_last_q;
  logic                              im_pend_q;
  logic                              last_in;
  vtm_rep_part_t                     re_part;
  vtm_rep_part_t                     im_part;

  assign last_in = in_valid_i && (in_tag_i.beat == REP_BEAT_LAST);

  always_ff @(posedge clk_i) begin
    for (int unsigned r = FIRST; r < REP_BEATS - 1; r++) begin
      if (in_valid_i && (in_tag_i.beat == REP_BEAT_W'(r))) begin
        gather_q[r] <= in_row_i;
      end
    end
    if (last_in) begin
      im_last_q <= in_row_i.im;
    end
  end

  always_comb begin
    re_part = '0;
    im_part = '0;
    for (int unsigned r = FIRST; r < REP_BEATS - 1; r++) begin
      re_part[r] = gather_q[r].re;
      im_part[r] = gather_q[r].im;
    end
    re_part[REP_BEATS-1] = in_row_i.re;
    im_part[REP_BEATS-1] = im_last_q;
  end

  // Output register: the real part with the last row, the imaginary part one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      im_pend_q   <= 1'b0;
    end else begin
      out_valid_o <= last_in | im_pend_q;
      im_pend_q   <= last_in;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_in) begin
      out_tag_o.beat <= REP_PART_RE;
      out_tag_o.rec  <= in_tag_i.rec;
      out_tag_o.sel  <= 1'b0;
      out_part_o     <= re_part;
    end else if (im_pend_q) begin
      out_tag_o.beat <= REP_PART_IM;
      out_part_o     <= im_part;
    end
  end

  assign pre_o     = last_in;
  assign pre_rec_o = in_tag_i.rec;

  // The beat's pass flag is the processor's own.
  logic unused_turn_rp;
  assign unused_turn_rp = in_tag_i.sel;

endmodule
