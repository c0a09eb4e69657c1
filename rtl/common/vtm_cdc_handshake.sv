// vtm_cdc_handshake: one-direction clock domain crossing, toggle request/acknowledge.
// Function: a transfer taken in the source domain (src_valid_i && src_ready_o) loads the payload
//   into a source register and flips the request toggle. The toggle crosses through a
//   vtm_sync_2ff; on its change the destination captures the payload from the source register
//   (stable since the take) and pulses dst_valid_o, then returns the toggle as the acknowledge
//   through a second vtm_sync_2ff. src_ready_o is high again once the acknowledge matches.
// Latency: about three dst_clk_i cycles to dst_valid_o; about three more src_clk_i cycles until
//   src_ready_o returns. dst_valid_o is high for one dst_clk_i cycle per transfer, no ready.
// Handshakes: valid/ready on the source side, a valid pulse on the destination side.
// Reset: each domain resets its own toggles; both resets are asserted together (at least two
//   cycles of the slower clock) so the toggles restart equal. Payload registers have no reset.
module vtm_cdc_handshake #(
    parameter int unsigned WIDTH = 8
) (
    // Source domain
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [WIDTH-1:0] src_data_i,
    // Destination domain
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o
);

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_cdc_handshake: WIDTH must be at least 1");
  end

  // Source domain.
  logic             src_take;
  logic             src_req_q;
  logic             src_ack_sync;
  logic [WIDTH-1:0] src_data_q;
  // Destination domain.
  logic             dst_req_sync;
  logic             dst_ack_q;
  logic             dst_new;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;

  assign src_ready_o = (src_req_q == src_ack_sync);
  assign src_take    = src_valid_i & src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_take) begin
      src_req_q <= ~src_req_q;
    end
  end

  // Payload held stable from the take until the acknowledge returns.
  always_ff @(posedge src_clk_i) begin
    if (src_take) begin
      src_data_q <= src_data_i;
    end
  end

  vtm_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  assign dst_new = (dst_req_sync != dst_ack_q);

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q   <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_ack_q   <= dst_req_sync;
      dst_valid_q <= dst_new;
    end
  end

  // src_data_q is stable whenever dst_new is seen: it changes only after the acknowledge.
  always_ff @(posedge dst_clk_i) begin
    if (dst_new) begin
      dst_data_q <= src_data_q;
    end
  end

  vtm_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

endmodule
