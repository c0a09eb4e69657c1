// vtm_rep_turn_rp: corner turn of the rotation replay from row beats to part beats, in front
//   of a Re pass.
// Function: gathers the REP_BEATS row beats of a vector (complex W words, row r in beat r);
//   when the last row arrives it sends the real parts of all rows as part beat REP_PART_RE,
//   and in the next cycle the imaginary parts as part beat REP_PART_IM. pre_o is high in the
//   cycle before the real part beat enters the output register, with that vector's entry on
//   pre_rec_o (the Re pass reads its direction store then).
// Latency: REP_TURN_RP_LAT (REP_BEATS) cycles from row 0 in the input to the real part beat in
//   the output register. A new vector may start right behind: the gather registers of rows
//   0 .. REP_BEATS-2 are read for the imaginary part beat at the edge where the next vector's
//   row 0 may overwrite the first of them; only the last row's imaginary part has its own hold.
// Handshakes: none (the pipeline never stalls); the row beats of a vector arrive on
//   consecutive cycles.
module vtm_rep_turn_rp
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
(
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

  vtm_qr_cw_t    [REP_BEATS-2:0] gather_q;
  vtm_qr_w_t                     im_last_q;
  logic                          im_pend_q;
  logic                          last_in;
  vtm_rep_part_t                 re_part;
  vtm_rep_part_t                 im_part;

  assign last_in = in_valid_i && (in_tag_i.beat == REP_BEAT_LAST);

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < REP_BEATS - 1; r++) begin
      if (in_valid_i && (in_tag_i.beat == REP_BEAT_W'(r))) begin
        gather_q[r] <= in_row_i;
      end
    end
    if (last_in) begin
      im_last_q <= in_row_i.im;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < REP_BEATS - 1; r++) begin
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
      out_part_o     <= re_part;
    end else if (im_pend_q) begin
      out_tag_o.beat <= REP_PART_IM;
      out_part_o     <= im_part;
    end
  end

  assign pre_o     = last_in;
  assign pre_rec_o = in_tag_i.rec;

endmodule
