// vtm_pipe_reg: one valid/ready pipeline register.
// Function: registers valid and data; ready passes combinationally
//   (in_ready_o = out_ready_i | ~out_valid_o).
// Latency: one cycle. Throughput: one transfer per cycle.
// Handshakes: valid/ready on both sides; out_data_o is stable while out_valid_o && !out_ready_i.
// Reset: the valid flag resets; the data register has an enable and no reset.
module vtm_pipe_reg #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Input interface
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    // Output interface
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  if (WIDTH < 1) begin : gen_width_check
    $error("vtm_pipe_reg: WIDTH must be at least 1");
  end

  logic             ready;
  logic             load;
  logic             valid_q;
  logic [WIDTH-1:0] data_q;

  assign ready = out_ready_i | ~valid_q;
  assign load  = in_valid_i & ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (ready) begin
      valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      data_q <= in_data_i;
    end
  end

  assign in_ready_o  = ready;
  assign out_valid_o = valid_q;
  assign out_data_o  = data_q;

endmodule
