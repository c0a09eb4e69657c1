// vtm_skid: two-entry skid buffer that registers valid/data and ready.
// Function: a main output register and a skid register. in_ready_o is a flop (high while the skid
//   register is empty), so neither valid nor ready passes combinationally through the cell.
// Latency: one cycle from an accepted input to out_valid_o.
// Throughput: one transfer per cycle.
// Handshakes: valid/ready on both sides; out_data_o is stable while out_valid_o && !out_ready_i.
// Reset: valid flags reset; data registers have enables and no reset.
module vtm_skid #(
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
    $error("vtm_skid: WIDTH must be at least 1");
  end

  logic             push;
  logic             pop;
  logic             out_load;
  logic             skid_load;
  logic             out_valid_q;
  logic             out_valid_d;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [WIDTH-1:0] out_data_q;
  logic [WIDTH-1:0] out_data_d;
  logic [WIDTH-1:0] skid_data_q;

  assign push = in_valid_i & ~skid_valid_q;
  assign pop  = out_valid_q & out_ready_i;

  // The output register refills when empty or emptied: from the skid register first (order).
  always_comb begin
    out_load    = (~out_valid_q | pop) & (skid_valid_q | push);
    out_data_d  = skid_valid_q ? skid_data_q : in_data_i;
    out_valid_d = (out_valid_q & ~pop) | out_load;
  end

  // An input that arrives while the output register stays full goes to the skid register.
  always_comb begin
    skid_load    = push & out_valid_q & ~pop;
    skid_valid_d = skid_load | (skid_valid_q & ~out_load);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= out_data_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = ~skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

endmodule
