// vtm_desc_fetch: descriptor fetch commands and the descriptor beat register of the job manager.
// Function: a round-robin arbiter takes one ring's descriptor request per cycle into a command
//   register (64-byte FETCH_DESC at the ring's descriptor address) that is held until the fetch
//   port takes it; a ring learns that its request was taken from req_take_o in the same cycle.
//   Descriptor beats from the read DMA are registered once and passed to every ring's
//   vtm_desc_check, which picks the beats of its own ring.
// Latency: request to command register one cycle; beat in to beat out one cycle.
// Handshakes: ring requests are level requests granted by req_take_o; the command is valid/ready;
//   beats are pulses with no back-pressure.
// Reset: the valid flags and the arbiter reset; command and beat data have enables, no reset.
module vtm_desc_fetch
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 8,
    parameter int unsigned AXI_DW    = 128
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Descriptor requests of the rings
    input  logic           [NUM_RINGS-1:0]                         req_valid_i,
    input  logic           [NUM_RINGS-1:0][AXI_AW-1:RING_BASE_LSB] req_addr_i,
    output logic           [NUM_RINGS-1:0]                         req_take_o,
    // Descriptor fetch command toward the fetch port
    output logic                                                   cmd_valid_o,
    input  logic                                                   cmd_ready_i,
    output vtm_fetch_cmd_t                                         cmd_o,
    // Descriptor beats from the read DMA
    input  logic                                                   rd_valid_i,
    input  vtm_desc_beat_t                                         rd_beat_i,
    input  logic           [   AXI_DW-1:0]                         rd_data_i,
    // Registered beats to the rings
    output logic                                                   beat_valid_o,
    output vtm_desc_beat_t                                         beat_o,
    output logic           [   AXI_DW-1:0]                         beat_data_o
);

  localparam int RingIdxW = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;

  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_rings_check
    $error("vtm_desc_fetch: NUM_RINGS must be 1..RINGS_LIMIT");
  end

  logic           [NUM_RINGS-1:0] grant;
  logic           [ RingIdxW-1:0] grant_idx;
  logic                           cmd_free;
  logic                           cmd_load;
  logic                           cmd_valid_q;
  vtm_fetch_cmd_t                 cmd_q;
  vtm_fetch_cmd_t                 cmd_d;
  logic                           beat_valid_q;
  vtm_desc_beat_t                 beat_q;
  logic           [   AXI_DW-1:0] beat_data_q;

  vtm_rr_arb #(
      .N(NUM_RINGS)
  ) u_req_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_valid_i),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (cmd_load)
  );

  // The command register takes a new request when it is empty or being emptied.
  assign cmd_free   = ~cmd_valid_q | cmd_ready_i;
  assign cmd_load   = cmd_free & (req_valid_i != '0);
  assign req_take_o = cmd_free ? grant : '0;

  always_comb begin
    cmd_d                    = '0;
    cmd_d.addr               = {req_addr_i[grant_idx], {RING_BASE_LSB{1'b0}}};
    cmd_d.nbytes             = FETCH_LEN_W'(DESC_BYTES);
    cmd_d.dest               = FETCH_DESC;
    cmd_d.ring[RingIdxW-1:0] = grant_idx;
    cmd_d.ctx[RingIdxW:1]    = grant_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q  <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      if (cmd_free) begin
        cmd_valid_q <= cmd_load;
      end
      beat_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_load) begin
      cmd_q <= cmd_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      beat_q      <= rd_beat_i;
      beat_data_q <= rd_data_i;
    end
  end

  assign cmd_valid_o  = cmd_valid_q;
  assign cmd_o        = cmd_q;
  assign beat_valid_o = beat_valid_q;
  assign beat_o       = beat_q;
  assign beat_data_o  = beat_data_q;

endmodule
