// fakeregfile_128x64: simulation model of the asap7 platform's 128-word, 64-bit 1R1W
//   register-file macro, for the layout flow's RAM wrapper syn/ram/vtm_ram_1r1w_wm.sv. The flow
//   itself takes the macro from its Liberty and LEF views; this model gives the netlist its
//   function in simulation.
// Function: write wdata_in at waddr_in on wclk when wen_in (bits with wmask_in high); read
//   raddr_in on rclk when ren_in. A read of the word written at the same edge returns the old
//   word (the behaviour the RAM wrapper's users are written for).
// Latency: rdata_out holds the read word after the rclk edge of the read, until the next read.
// Handshakes: none. No reset: the contents are undefined until written.
module fakeregfile_128x64 (
    // Read port
    output logic [64-1:0] rdata_out,
    input  logic [ 7-1:0] raddr_in,
    input  logic          ren_in,
    input  logic          rclk,
    // Write port
    input  logic [64-1:0] wdata_in,
    input  logic [ 7-1:0] waddr_in,
    input  logic          wen_in,
    input  logic [64-1:0] wmask_in,
    input  logic          wclk
);

  logic [64-1:0] mem_q[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
