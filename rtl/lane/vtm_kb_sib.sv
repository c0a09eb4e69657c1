// vtm_kb_sib: sibling unit of the NC loop (the thesis, Appendix B.5: the sibling PED is
//   computed ahead, off the loop's compare path).
// Function: when the loop announces a path whose parent has a child beyond the ones the entry
//   already carries, the loop starts that child here with its saturated |e|; the unit squares
//   it and forms sat(parent PED + (u * u + 2^9) >> 10, 2^20-1). The result goes back to the
//   parent's slot of the loop's payload table (a write by slot). One unit per loop: the loop
//   starts at most one child per cycle, and no list entry computes a PED.
// Latency: the result is presented in the cycle after the start (one register stage: the
//   square; the rounding and saturating add drive the loop's write).
// Throughput: one start per cycle.
// Handshakes: none (start_i is a single-cycle pulse, wr_valid_o likewise).
module vtm_kb_sib
  import vtm_lane_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Start: parent's slot, parent PED and u of the child
    input  logic                 start_i,
    input  logic [NC_SLOT_W-1:0] start_slot_i,
    input  logic [    PED_W-1:0] start_ped_par_i,
    input  logic [      U_W-1:0] start_u_i,
    // Result, written into the loop's payload table by slot
    output logic                 wr_valid_o,
    output logic [NC_SLOT_W-1:0] wr_slot_o,
    output logic [    PED_W-1:0] wr_ped_o
);

  logic                 valid_q;
  logic [NC_SLOT_W-1:0] slot_q;
  logic [    PED_W-1:0] ped_par_q;
  logic [     SQ_W-1:0] sq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      slot_q    <= start_slot_i;
      ped_par_q <= start_ped_par_i;
      sq_q      <= SQ_W'(start_u_i) * SQ_W'(start_u_i);
    end
  end

  assign wr_valid_o = valid_q;
  assign wr_slot_o  = slot_q;
  assign wr_ped_o   = kb_ped_add(ped_par_q, sq_q);

endmodule
