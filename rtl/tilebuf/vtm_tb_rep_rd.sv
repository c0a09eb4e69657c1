// vtm_tb_rep_rd: replay read path of the tile buffer.
// Function: when the head slot of the order queue is a complete TILE_Y tile and this path is
//   idle, reads its y vectors in order, one whole vector per transfer. Vector k holds slot
//   elements TB_Y_OFFSET + k*NR + i (i < NR), consecutive, so its NR elements lie in NR
//   different banks (NR <= LANES) and are read in one cycle; with fewer banks than NR (64-bit
//   bus, NR > 2) the vector is read LANES elements per cycle, NR_MAX / LANES cycles at most.
//   Bank b reads the element of its bank among the LANES consecutive ones from the read base
//   (the row of the base, plus one when b lies below the base's bank). Elements at and above NR
//   are zero. Vectors wait in a two-entry output queue; reads issue only when it has room.
// Latency: first read one cycle after the start, the vector in the output queue two cycles
//   after its (last) read issued; one vector per cycle (per read cycle count) after that.
// Handshakes: start pops the order queue; tb_rep valid/ready; rep_release_o is a single-cycle
//   request with the slot, in the cycle the tile's last vector is taken.
module vtm_tb_rep_rd
  import vtm_pkg::*;
#(
    parameter  int unsigned LANES   = 4,
    parameter  int unsigned BANK_AW = 3,
    localparam int unsigned LaneW   = (LANES > 1) ? $clog2(LANES) : 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Head of the slot order queue (a TILE_Y slot) and the sizes of its tile
    input  logic                                     slot_rep_valid_i,
    output logic                                     slot_rep_start_o,
    input  logic        [TB_SLOT_W-1:0]              slot_rep_slot_i,
    input  logic                                     slot_rep_complete_i,
    input  logic        [     NR_W-1:0]              slot_rep_nr_i,
    input  logic        [     YT_W-1:0]              slot_rep_nvec_i,
    // Bank reads: the slot, and per bank the read enable and address
    output logic        [TB_SLOT_W-1:0]              rep_rd_slot_o,
    output logic        [    LANES-1:0]              rep_rd_re_o,
    output logic        [    LANES-1:0][BANK_AW-1:0] rep_rd_addr_o,
    // Read data of the slot read in the previous cycle, per bank
    input  vtm_sample_t [    LANES-1:0]              rep_rd_data_i,
    // Vectors to the replay (header and error flag are added by the tile buffer)
    output logic                                     rep_out_valid_o,
    input  logic                                     rep_out_ready_i,
    output logic        [     YT_W-1:0]              rep_out_vec_o,
    output logic                                     rep_out_last_o,
    output vtm_sample_t [   NR_MAX-1:0]              rep_out_y_o,
    // Release: the tile's last vector was taken; the slot is that of the vector at the output
    output logic                                     rep_release_o,
    output logic        [TB_SLOT_W-1:0]              rep_release_slot_o
);

  localparam int unsigned Cycles = (NR_MAX + LANES - 1) / LANES;
  localparam int unsigned CycW = (Cycles > 1) ? $clog2(Cycles) : 1;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned ElemHiW = TB_ELEM_W - LaneW;
  localparam logic [CycW-1:0] CycOne = 1;

  if ((LANES < 2) || ((LANES & (LANES - 1)) != 0)) begin : gen_lanes_check
    $error("vtm_tb_rep_rd: LANES must be a power of two, at least 2");
  end
  if ((LaneW + CycW) > NR_W) begin : gen_cyc_check
    $error("vtm_tb_rep_rd: the read cycle index must fit in NR - 1");
  end

  typedef struct packed {
    logic [TB_SLOT_W-1:0]     slot;
    logic [YT_W-1:0]          vec;
    logic                     last;
    vtm_sample_t [NR_MAX-1:0] y;
  } vtm_tb_rep_out_t;

  // Read schedule.
  logic                            active_q;
  logic                            start;
  logic                            issue;
  logic                            rd_ok;
  logic            [TB_SLOT_W-1:0] slot_q;
  logic            [     NR_W-1:0] nr_q;
  logic            [     YT_W-1:0] nvec_last_q;
  logic            [     YT_W-1:0] vec_q;
  logic            [TB_ELEM_W-1:0] base_q;
  logic            [TB_ELEM_W-1:0] vbase_q;
  logic            [     CycW-1:0] cyc_q;
  logic            [     CycW-1:0] cyc_end_q;
  // NR - 1: only the bits above the in-cycle lane index name the read cycle.
  // verilator lint_off UNUSEDSIGNAL
  logic            [     NR_W-1:0] nr_m1;
  // verilator lint_on UNUSEDSIGNAL
  logic                            cyc_last;
  logic                            vec_last;
  // Read stage.
  logic                            rd_valid_q;
  logic                            rd_cyc_last_q;
  logic            [     CycW-1:0] rd_cyc_q;
  logic            [    LaneW-1:0] rd_lo_q;
  logic            [     NR_W-1:0] rd_nr_q;
  logic            [TB_SLOT_W-1:0] rd_slot_q;
  logic            [     YT_W-1:0] rd_vec_q;
  logic                            rd_last_q;
  vtm_sample_t     [   NR_MAX-1:0] asm_y;
  vtm_sample_t     [   NR_MAX-1:0] asm_q;
  vtm_tb_rep_out_t                 out_push;
  vtm_tb_rep_out_t                 out_head;
  logic            [OutCountW-1:0] out_count;
  logic                            unused_out_in_ready;

  // A read cycle covers LANES elements; the vector's last cycle is (NR - 1) / LANES.
  assign nr_m1    = slot_rep_nr_i - NR_W'(1'b1);
  assign cyc_last = (cyc_q == cyc_end_q);
  assign vec_last = (vec_q == nvec_last_q);
  // The output queue has room for the vector being read and the one in the read stage.
  assign rd_ok    = (out_count + OutCountW'(rd_valid_q & rd_cyc_last_q)) < OutCountW'(OutDepth);
  assign start    = ~active_q & slot_rep_valid_i & slot_rep_complete_i;
  assign issue    = active_q & rd_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (issue && cyc_last && vec_last) begin
      active_q <= 1'b0;
    end
  end

  // Position: vector index, its first element (accumulated by NR), the read cycle in it.
  always_ff @(posedge clk_i) begin
    if (start) begin
      slot_q      <= slot_rep_slot_i;
      nr_q        <= slot_rep_nr_i;
      nvec_last_q <= slot_rep_nvec_i - YT_W'(1'b1);
      vec_q       <= '0;
      vbase_q     <= TB_ELEM_W'(TB_Y_OFFSET);
      base_q      <= TB_ELEM_W'(TB_Y_OFFSET);
      cyc_q       <= '0;
      cyc_end_q   <= nr_m1[LaneW+:CycW];
    end else if (issue) begin
      if (cyc_last) begin
        vec_q   <= vec_q + YT_W'(1'b1);
        vbase_q <= vbase_q + TB_ELEM_W'(nr_q);
        base_q  <= vbase_q + TB_ELEM_W'(nr_q);
        cyc_q   <= '0;
      end else begin
        base_q <= base_q + TB_ELEM_W'(LANES);
        cyc_q  <= cyc_q + CycOne;
      end
    end
  end

  // Bank addresses of the LANES elements from base_q.
  always_comb begin
    logic [  LaneW-1:0] lo;
    logic [ElemHiW-1:0] hi;
    lo = base_q[LaneW-1:0];
    hi = base_q[TB_ELEM_W-1:LaneW];
    for (int unsigned b = 0; b < LANES; b++) begin
      logic [ElemHiW-1:0] row;
      row = hi + ElemHiW'(LaneW'(b) < lo);
      rep_rd_addr_o[b] = row[BANK_AW-1:0];
      rep_rd_re_o[b] = issue;
    end
  end

  assign rep_rd_slot_o    = slot_q;
  assign slot_rep_start_o = start;

  // Read stage: which vector elements the banks answer for.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd_cyc_last_q <= cyc_last;
      rd_cyc_q      <= cyc_q;
      rd_lo_q       <= base_q[LaneW-1:0];
      rd_nr_q       <= nr_q;
      rd_slot_q     <= slot_q;
      rd_vec_q      <= vec_q;
      rd_last_q     <= vec_last;
    end
  end

  // Element i = cyc * LANES + j of the vector comes from bank (lo + j) mod LANES; earlier read
  // cycles of the vector are in asm_q, elements no cycle covers are zero.
  always_comb begin
    if (rd_cyc_q == '0) begin
      asm_y = '0;
    end else begin
      asm_y = asm_q;
    end
    for (int unsigned c = 0; c < Cycles; c++) begin
      for (int unsigned j = 0; j < LANES; j++) begin
        logic [LaneW-1:0] bank;
        bank = rd_lo_q + LaneW'(j);
        if (((c * LANES + j) < NR_MAX) && (rd_cyc_q == CycW'(c))) begin
          asm_y[c*LANES+j] = (NR_W'(c * LANES + j) < rd_nr_q) ? rep_rd_data_i[bank] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      asm_q <= asm_y;
    end
  end

  always_comb begin
    out_push.slot = rd_slot_q;
    out_push.vec  = rd_vec_q;
    out_push.last = rd_last_q;
    out_push.y    = asm_y;
  end

  vtm_fifo #(
      .WIDTH($bits(vtm_tb_rep_out_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_valid_q & rd_cyc_last_q),
      .in_ready_o (unused_out_in_ready),
      .in_data_i  (out_push),
      .out_valid_o(rep_out_valid_o),
      .out_ready_i(rep_out_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign rep_out_vec_o      = out_head.vec;
  assign rep_out_last_o     = out_head.last;
  assign rep_out_y_o        = out_head.y;
  assign rep_release_o      = rep_out_valid_o & rep_out_ready_i & out_head.last;
  assign rep_release_slot_o = out_head.slot;

endmodule
