// vtm_rep_ser: serializer at the input of the rotation replay pipeline.
// Function: takes one y vector (NR_MAX samples) when issue_i is high and sends its rows as
//   REP_BEATS row beats on consecutive cycles, each sample converted to a W word (x << 4,
//   exact), tagged with its row and the vector's record entry. ready_o is high when the last
//   row of the previous vector is in the output register (or none is left), so vectors enter
//   back to back, one every REP_BEATS cycles.
// Latency: row 0 is in the output register one cycle after issue_i.
// Handshakes: issue_i must be high only with ready_o high.
module vtm_rep_ser
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Vector in
    output logic                      ready_o,
    input  logic                      issue_i,
    input  logic         [ REC_W-1:0] issue_rec_i,
    input  vtm_sample_t  [NR_MAX-1:0] issue_y_i,
    // Row beats out, registered
    output logic                      out_valid_o,
    output vtm_rep_tag_t              out_tag_o,
    output vtm_qr_cw_t                out_row_o
);

  localparam logic [REP_BEAT_W-1:0] BeatOne = REP_BEAT_W'(1);

  // Rows 1 .. NR_MAX-1 of the vector (row 0 leaves in the cycle of issue_i).
  vtm_sample_t [    NR_MAX-1:1] y_q;
  vtm_sample_t                  y_next;
  logic        [REP_BEAT_W-1:0] next_q;
  logic                         busy_q;

  // Sample (Q4.11) to W word (Q6.15): sign extension and an exact shift by QR_IN_SHIFT.
  function automatic vtm_qr_w_t to_w(input logic signed [SAMPLE_W-1:0] s);
    return vtm_qr_w_t'(s) <<< QR_IN_SHIFT;
  endfunction

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      y_q <= issue_y_i[NR_MAX-1:1];
    end
  end

  always_comb begin
    y_next = y_q[1];
    for (int unsigned r = 2; r < NR_MAX; r++) begin
      if (next_q == REP_BEAT_W'(r)) begin
        y_next = y_q[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      busy_q      <= 1'b0;
      next_q      <= '0;
    end else begin
      out_valid_o <= issue_i | busy_q;
      if (issue_i) begin
        busy_q <= 1'b1;
        next_q <= BeatOne;
      end else if (busy_q) begin
        busy_q <= (next_q != REP_BEAT_LAST);
        next_q <= next_q + BeatOne;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      out_tag_o.beat <= '0;
      out_tag_o.rec  <= issue_rec_i;
      out_tag_o.sel  <= 1'b0;
      out_row_o.re   <= to_w(issue_y_i[0].re);
      out_row_o.im   <= to_w(issue_y_i[0].im);
    end else if (busy_q) begin
      out_tag_o.beat <= next_q;
      out_row_o.re   <= to_w(y_next.re);
      out_row_o.im   <= to_w(y_next.im);
    end
  end

  assign ready_o = !busy_q;

endmodule
