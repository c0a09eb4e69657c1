// tb_tilebuf_if: the ports of one vtm_tile_buf (unit ports of vtm_tile_buf), driven and sampled
// by the tile-buffer testbench classes.
// Function: signal bundle and the common cycle counter. The drivers write their inputs with
//   nonblocking assignments right after a rising edge; the monitors sample on the rising edge
//   (they see the values of the cycle that ends at that edge, and cyc of that cycle).
// Handshakes: jm_tb_cmd_* valid/ready; rd_tb_* beats are pulses (always accepted);
//   tb_jm_slot_free is a pulse with the released slot's index tb_jm_slot_free_slot; tb_qr_* and
//   tb_rep_* valid/ready. rd_tb_data is AXI_DW_MAX wide; the top connects its low AXI_DW bits.
//   rst_req_n lets a test reset the tile buffer under traffic; the top ANDs it into the reset.
interface tb_tilebuf_if (
    input logic clk,
    input logic rst_n
);
  import vtm_pkg::*;

  logic                             jm_tb_cmd_valid;
  logic                             jm_tb_cmd_ready;
  vtm_tile_cmd_t                    jm_tb_cmd;
  logic                             rd_tb_valid;
  vtm_tb_beat_t                     rd_tb_beat;
  logic            [AXI_DW_MAX-1:0] rd_tb_data;
  logic                             tb_jm_slot_free;
  logic            [ TB_SLOT_W-1:0] tb_jm_slot_free_slot;
  logic                             tb_qr_valid;
  logic                             tb_qr_ready;
  vtm_qr_in_t                       tb_qr_data;
  logic                             tb_rep_valid;
  logic                             tb_rep_ready;
  vtm_rep_in_t                      tb_rep_data;
  // Reset request of the test (reset under traffic): low resets the tile buffer.
  logic                             rst_req_n = 1'b1;
  // Cycle number, counted from the start of the simulation.
  longint unsigned                  cyc = 0;

  always @(posedge clk) cyc <= cyc + 1;
endinterface
