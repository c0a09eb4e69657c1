// vtm_rst_sync: reset synchroniser, asynchronous assert and synchronous de-assert.
// Function: rst_no falls as soon as rst_ni falls and rises on the second clk_i edge after rst_ni
//   rises. In test mode (test_mode_i high) rst_no = rst_ni, so scan controls the reset directly.
// Latency: two clk_i cycles for the de-assertion.
// Handshakes: none. test_mode_i is static during functional operation.
module vtm_rst_sync (
    input  logic clk_i,
    // Asynchronous reset in, active low
    input  logic rst_ni,
    // Test-mode bypass
    input  logic test_mode_i,
    // Synchronised reset out, active low
    output logic rst_no
);

  logic [1:0] rst_sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_sync_q <= 2'b00;
    end else begin
      rst_sync_q <= {rst_sync_q[0], 1'b1};
    end
  end

  assign rst_no = test_mode_i ? rst_ni : rst_sync_q[1];

endmodule
