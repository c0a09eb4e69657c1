// vtm_rep_dly: beat delay of the rotation replay: DELAY register stages on a beat stream, which
//   move a pass's beats onto the cycles of the 4-cycle interval its shared processor keeps free
//   for it (vtm_rep_pkg, schedule).
// Function: the beat (valid, tag, words of type data_t) leaves DELAY cycles after it entered.
//   pre_o is high in the cycle before a beat tagged FIRST_BEAT enters the output register, with
//   its record entry on pre_rec_o (the next pass reads its direction store then). DELAY = 0 is
//   a wire: the beat passes as it came, and the notice is the upstream's (in_pre_i).
// Latency: DELAY cycles (0 .. 3). Handshakes: none (the pipeline never stalls).
module vtm_rep_dly
  import vtm_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter int unsigned                  DELAY      = 1,
    parameter type                          data_t     = logic,
    parameter logic        [REP_BEAT_W-1:0] FIRST_BEAT = '0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Beat in
    input  logic                     in_valid_i,
    input  vtm_rep_tag_t             in_tag_i,
    input  data_t                    in_data_i,
    // The upstream's read notice for a beat about to enter its output register (DELAY = 0)
    input  logic                     in_pre_i,
    input  logic         [REC_W-1:0] in_pre_rec_i,
    // Read notice
    output logic                     pre_o,
    output logic         [REC_W-1:0] pre_rec_o,
    // Beat out, registered
    output logic                     out_valid_o,
    output vtm_rep_tag_t             out_tag_o,
    output data_t                    out_data_o
);

  if (DELAY > 3) begin : gen_delay_check
    $error("vtm_rep_dly: DELAY must be 0 .. 3");
  end

  logic         [DELAY:0] s_valid;
  vtm_rep_tag_t [DELAY:0] s_tag;
  data_t                  s_data  [DELAY+1];

  assign s_valid[0] = in_valid_i;
  assign s_tag[0]   = in_tag_i;
  assign s_data[0]  = in_data_i;

  for (genvar k = 0; k < DELAY; k++) begin : gen_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        s_valid[k+1] <= 1'b0;
      end else begin
        s_valid[k+1] <= s_valid[k];
      end
    end

    always_ff @(posedge clk_i) begin
      if (s_valid[k]) begin
        s_tag[k+1]  <= s_tag[k];
        s_data[k+1] <= s_data[k];
      end
    end
  end

  if (DELAY == 0) begin : gen_wire
    assign pre_o     = in_pre_i;
    assign pre_rec_o = in_pre_rec_i;
    // A wire has no registers.
    logic unused_dly_clk;
    assign unused_dly_clk = ^{clk_i, rst_ni};
  end else begin : gen_regs
    assign pre_o     = s_valid[DELAY-1] && (s_tag[DELAY-1].beat == FIRST_BEAT);
    assign pre_rec_o = s_tag[DELAY-1].rec;
    // The upstream's notice is early by the delay; the last stage's input gives the notice.
    logic unused_dly;
    assign unused_dly = ^{in_pre_i, in_pre_rec_i};
  end
  assign out_valid_o = s_valid[DELAY];
  assign out_tag_o   = s_tag[DELAY];
  assign out_data_o  = s_data[DELAY];

endmodule
