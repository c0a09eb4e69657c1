// tb_replay_if: the ports of one vtm_rot_replay (unit page "vtm_rot_replay (Rotation replay)"),
// driven and sampled by the replay testbench classes.
// Function: signal bundle and the common cycle counter. The drivers write with nonblocking
//   assignments right after a rising edge; the monitors sample on the rising edge (they see the
//   values of the cycle that ends at that edge, and cyc of that cycle). The direction record is
//   a plain vector of the 554 bits of vtm_qr_pkg::vtm_dirrec_t in the bit positions of the
//   specification (chapter "QR decomposition by CORDIC", section "Direction record"); the top
//   casts it to the struct. rst_req_n lets a test reset the unit under traffic; the top ANDs it
//   into the reset.
// Handshakes: qr_rep_*, tb_rep_* and rep_dist_* valid/ready.
interface tb_replay_if (
    input logic clk,
    input logic rst_n
);
  import vtm_pkg::*;

  localparam int unsigned DIRREC_BITS = 554;

  logic                              qr_rep_valid;
  logic                              qr_rep_ready;
  logic            [DIRREC_BITS-1:0] qr_rep_rec;
  vtm_tile_hdr_t                     qr_rep_hdr;
  logic                              tb_rep_valid;
  logic                              tb_rep_ready;
  vtm_rep_in_t                       tb_rep_data;
  logic                              rep_dist_valid;
  logic                              rep_dist_ready;
  vtm_rep_vec_t                      rep_dist_data;
  // Reset request of the test (reset under traffic): low resets the unit.
  logic                              rst_req_n = 1'b1;
  // Cycle number, counted from the start of the simulation.
  longint unsigned                   cyc = 0;

  always @(posedge clk) cyc <= cyc + 1;
endinterface
