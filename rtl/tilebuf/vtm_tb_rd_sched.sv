// vtm_tb_rd_sched: read schedule of the tile buffer.
// Function: when the head slot of the order queue is complete, walks its tile in the QR input
//   schedule of Thesis "VLSI Implementation of Digital Signal Processing Algorithms for MIMO
//   Detection and Channel Pre-Processing", Appendix C, Table C.1, generalised to NR x NT and
//   nvec y vectors: for row i = 0..NR-1, H[i][0..NT-1] (slot elements i*NT + j, consecutive),
//   then element i of y vector k = 0..nvec-1 (slot element TB_Y_OFFSET + k*NR + i). Element
//   addresses are accumulated (no multiply). One read per cycle while rd_issue_ok_i is high.
// Latency: the first read of a tile issues one cycle after its slot is seen complete at the
//   queue head (one cycle to load the counters); reads of a tile are back to back.
// Handshakes: the order queue head (a TILE_H slot) is popped (slot_sched_ready_o) when the tile
//   starts, so a younger TILE_Y tile can start on the replay path while this one streams.
module vtm_tb_rd_sched
  import vtm_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Head of the slot order queue and the sizes of its tile
    input  logic                 slot_sched_valid_i,
    output logic                 slot_sched_ready_o,
    input  logic [TB_SLOT_W-1:0] slot_sched_slot_i,
    input  logic                 slot_sched_complete_i,
    input  logic [     NT_W-1:0] slot_sched_nt_i,
    input  logic [     NR_W-1:0] slot_sched_nr_i,
    input  logic [     YT_W-1:0] slot_sched_nvec_i,
    // Output space: a read may issue in this cycle
    input  logic                 rd_issue_ok_i,
    // Read request to the banks
    output logic                 rd_req_valid_o,
    output logic [TB_SLOT_W-1:0] rd_req_slot_o,
    output logic [TB_ELEM_W-1:0] rd_req_elem_o,
    output logic                 rd_req_first_o,
    output logic                 rd_req_last_o
);

  typedef enum logic {
    PHASE_H = 1'b0,  // H row elements
    PHASE_Y = 1'b1   // element of each y vector
  } vtm_tb_phase_e;

  logic                          active_q;
  logic                          active_d;
  logic                          start;
  logic                          issue;
  logic          [TB_SLOT_W-1:0] slot_q;
  vtm_tb_phase_e                 phase_q;
  vtm_tb_phase_e                 phase_d;
  logic          [     NR_W-1:0] row_q;
  logic          [     NR_W-1:0] row_d;
  logic          [     NT_W-1:0] col_q;
  logic          [     NT_W-1:0] col_d;
  logic          [     YT_W-1:0] vec_q;
  logic          [     YT_W-1:0] vec_d;
  logic          [TB_ELEM_W-1:0] h_ptr_q;
  logic          [TB_ELEM_W-1:0] h_ptr_d;
  logic          [TB_ELEM_W-1:0] y_ptr_q;
  logic          [TB_ELEM_W-1:0] y_ptr_d;
  logic          [TB_ELEM_W-1:0] y_row_q;
  logic          [TB_ELEM_W-1:0] y_row_d;
  logic          [     NT_W-1:0] nt_last_q;
  logic          [     NR_W-1:0] nr_last_q;
  logic          [     NR_W-1:0] nr_q;
  logic          [     YT_W-1:0] nvec_last_q;
  logic                          row_last;
  logic                          col_last;
  logic                          vec_last;
  logic                          tile_last;

  assign start     = ~active_q & slot_sched_valid_i & slot_sched_complete_i;
  assign issue     = active_q & rd_issue_ok_i;
  assign row_last  = (row_q == nr_last_q);
  assign col_last  = (col_q == nt_last_q);
  assign vec_last  = (vec_q == nvec_last_q);
  assign tile_last = (phase_q == PHASE_Y) & vec_last & row_last;

  always_comb begin
    active_d = active_q;
    if (start) begin
      active_d = 1'b1;
    end else if (issue && tile_last) begin
      active_d = 1'b0;
    end
  end

  // Position in the schedule: counters for the row, the column (H phase) and the y vector
  // (Y phase), plus the slot element pointers they address.
  always_comb begin
    phase_d = phase_q;
    row_d   = row_q;
    col_d   = col_q;
    vec_d   = vec_q;
    h_ptr_d = h_ptr_q;
    y_ptr_d = y_ptr_q;
    y_row_d = y_row_q;
    if (start) begin
      phase_d = PHASE_H;
      row_d   = '0;
      col_d   = '0;
      vec_d   = '0;
      h_ptr_d = '0;
      y_ptr_d = TB_ELEM_W'(TB_Y_OFFSET);
      y_row_d = TB_ELEM_W'(TB_Y_OFFSET);
    end else if (issue) begin
      if (phase_q == PHASE_H) begin
        h_ptr_d = h_ptr_q + TB_ELEM_W'(1'b1);
        if (col_last) begin
          phase_d = PHASE_Y;
          vec_d   = '0;
          y_ptr_d = y_row_q;
        end else begin
          col_d = col_q + NT_W'(1'b1);
        end
      end else if (vec_last) begin
        phase_d = PHASE_H;
        col_d   = '0;
        row_d   = row_q + NR_W'(1'b1);
        y_row_d = y_row_q + TB_ELEM_W'(1'b1);
      end else begin
        vec_d   = vec_q + YT_W'(1'b1);
        y_ptr_d = y_ptr_q + TB_ELEM_W'(nr_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      slot_q      <= '0;
      phase_q     <= PHASE_H;
      row_q       <= '0;
      col_q       <= '0;
      vec_q       <= '0;
      h_ptr_q     <= '0;
      y_ptr_q     <= '0;
      y_row_q     <= '0;
      nt_last_q   <= '0;
      nr_last_q   <= '0;
      nr_q        <= '0;
      nvec_last_q <= '0;
    end else begin
      active_q <= active_d;
      phase_q  <= phase_d;
      row_q    <= row_d;
      col_q    <= col_d;
      vec_q    <= vec_d;
      h_ptr_q  <= h_ptr_d;
      y_ptr_q  <= y_ptr_d;
      y_row_q  <= y_row_d;
      if (start) begin
        slot_q      <= slot_sched_slot_i;
        nt_last_q   <= slot_sched_nt_i - NT_W'(1'b1);
        nr_last_q   <= slot_sched_nr_i - NR_W'(1'b1);
        nr_q        <= slot_sched_nr_i;
        nvec_last_q <= slot_sched_nvec_i - YT_W'(1'b1);
      end
    end
  end

  assign slot_sched_ready_o = start;
  assign rd_req_valid_o     = issue;
  assign rd_req_slot_o      = slot_q;
  assign rd_req_elem_o      = (phase_q == PHASE_H) ? h_ptr_q : y_ptr_q;
  assign rd_req_first_o     = (phase_q == PHASE_H) & (row_q == '0) & (col_q == '0);
  assign rd_req_last_o      = tile_last;

endmodule
