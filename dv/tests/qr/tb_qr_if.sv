// tb_qr_if: the ports of one vtm_qr_engine (unit ports of vtm_qr_engine), driven and sampled by
// the QR testbench classes.
// Function: signal bundle and the common cycle counter. The drivers write with nonblocking
//   assignments right after a rising edge; the monitors sample on the rising edge (they see the
//   values of the cycle that ends at that edge, and cyc of that cycle). The direction record is
//   a plain vector of the 554 bits of vtm_qr_pkg::vtm_dirrec_t in the bit positions of the
//   specification (section "Direction record"). rst_req_n lets a test reset the engine under
//   traffic; the top ANDs it into the reset.
// Handshakes: tb_qr_*, qr_dist_* and qr_rep_* valid/ready.
interface tb_qr_if (
    input logic clk,
    input logic rst_n
);
  import vtm_pkg::*;

  localparam int unsigned DIRREC_BITS = 554;

  logic                              tb_qr_valid;
  logic                              tb_qr_ready;
  vtm_qr_in_t                        tb_qr_data;
  logic                              qr_dist_valid;
  logic                              qr_dist_ready;
  vtm_qr_vec_t                       qr_dist_data;
  logic                              qr_rep_valid;
  logic                              qr_rep_ready;
  logic            [DIRREC_BITS-1:0] qr_rep_rec;
  // Reset request of the test (reset under traffic): low resets the engine.
  logic                              rst_req_n = 1'b1;
  // Cycle number, counted from the start of the simulation.
  longint unsigned                   cyc = 0;

  always @(posedge clk) cyc <= cyc + 1;
endinterface
