// vtm_status_arb: status write-back arbiter of the job manager.
// Function: the rings' completion logic each request one status word write at a time (the
//   head job of the ring); a round-robin arbiter takes one request per cycle into an output
//   register held until the write DMA takes it. A ring learns that its request was taken from
//   req_take_o in the same cycle and then waits for the write DMA's acknowledge of its ring.
// Latency: request to output register one cycle.
// Handshakes: ring requests are level requests granted by req_take_o; the output is
//   valid/ready toward the write DMA.
// Reset: the valid flag and the arbiter reset; the status write register has an enable.
module vtm_status_arb
  import vtm_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Status write requests of the rings
    input  logic           [NUM_RINGS-1:0] req_valid_i,
    input  vtm_status_wr_t [NUM_RINGS-1:0] req_i,
    output logic           [NUM_RINGS-1:0] req_take_o,
    // Status write toward the write DMA
    output logic                           wr_valid_o,
    input  logic                           wr_ready_i,
    output vtm_status_wr_t                 wr_o
);

  localparam int RingIdxW = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;

  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_rings_check
    $error("vtm_status_arb: NUM_RINGS must be 1..RINGS_LIMIT");
  end

  logic           [NUM_RINGS-1:0] grant;
  logic           [ RingIdxW-1:0] grant_idx;
  logic                           out_free;
  logic                           out_load;
  logic                           out_valid_q;
  vtm_status_wr_t                 out_q;

  vtm_rr_arb #(
      .N(NUM_RINGS)
  ) u_req_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_valid_i),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (out_load)
  );

  assign out_free   = ~out_valid_q | wr_ready_i;
  assign out_load   = out_free & (req_valid_i != '0);
  assign req_take_o = out_free ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= req_i[grant_idx];
    end
  end

  assign wr_valid_o = out_valid_q;
  assign wr_o       = out_q;

endmodule
