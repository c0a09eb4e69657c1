// vtm_tile_gen: tile generator of one ring.
// Function: start_i loads a validated descriptor into the generator and assigns its job
//   context. For each tile the generator offers n = min(4, vectors left, group vectors left)
//   y vectors with the group's H address, the first y address and the LLR address of the tile's
//   first vector. Addresses advance by accumulation: y by n * Y_STRIDE and LLR by n * NT * m
//   (1x, 2x, 3x and 4x multiples precomputed per job, shift-add only), H by H_STRIDE at the end
//   of each group. Single-step applies while the ring's CTRL[3] is set or a job with the step
//   flag is in the generator: a tile is then offered only with the step credit, which a step
//   pulse gives (at most one held, also while idle) and the tile's dispatch uses; it is dropped
//   outside single-step, on an accepted abort and while the job is killed. stop_i (the job was
//   killed) returns the generator to idle. With each tile it offers the tile's bandwidth cost in
//   AXI data beats by part (H, y, LLR, status write), computed with the tile's size.
// Latency: one cycle after start_i or after a taken tile to compute the next tile; a ring offers
//   at most one tile every two cycles, well above what the QR engines take.
// Handshakes: tile_valid_o/take_i (the dispatcher takes the tile in the cycle take_i is high;
//   valid does not depend on take_i); tile_req_o is the arbitration request (tiles left);
//   done_o pulses when the job's last tile is taken.
// Reset: state and step credit reset; job and tile registers have enables, no reset.
module vtm_tile_gen
  import vtm_pkg::*;
  import vtm_jm_pkg::*;
#(
    parameter int unsigned RING   = 0,
    parameter int unsigned AXI_DW = 128
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // Job start from the ring controller
    input  logic         start_i,
    input  logic         start_slot_i,
    // The completion fields (flags irq and wb, tag) are kept by the ring controller.
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_jm_desc_t start_desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         llr_inv_i,
    input  logic         stop_i,
    // Single-step control from the ring's registers, and the ring's accepted abort (pulse)
    input  logic         single_step_i,
    input  logic         step_i,
    input  logic         abort_i,
    // Tile offered to the dispatcher; tile_req_o stays high from the job start to its last
    // tile (also while the next tile is computed) so that the ring keeps its weighted turn
    output logic         tile_req_o,
    output logic         tile_valid_o,
    output vtm_jm_tile_t tile_o,
    input  logic         take_i,
    // Generator state
    output logic         busy_o,
    output logic         done_o
);

  typedef enum logic [1:0] {
    GEN_IDLE  = 2'd0,  // no job
    GEN_CALC  = 2'd1,  // computing the next tile's size and flags
    GEN_READY = 2'd2   // tile offered
  } vtm_gen_state_e;

  localparam logic [YT_W-1:0] NvecMax = YT_W'(Y_PER_TILE);
  localparam logic [YT_W-1:0] NvecOne = 1;
  localparam int unsigned LgBeat = $clog2(AXI_DW / 8);

  if (AXI_DW != 64 && AXI_DW != 128) begin : gen_dw_check
    $error("vtm_tile_gen: AXI_DW must be 64 or 128");
  end

  vtm_gen_state_e                    state_q;
  vtm_gen_state_e                    state_d;
  logic                              step_credit_q;
  logic                              step_credit_d;
  logic                              step_on;
  logic                              load;
  logic                              advance;
  logic                              calc;
  // Job constants.
  logic                              slot_q;
  vtm_det_params_t                   params_q;
  logic                              flag_step_q;
  logic                              flag_cap_q;
  logic                              flag_wb_q;
  logic            [        G_W-1:0] g_q;
  logic            [   STRIDE_W-1:0] h_stride_q;
  logic            [   STRIDE_W-1:0] y_stride_q;
  logic            [   STRIDE_W+1:0] y_stride_x3_q;
  logic                              y_run_q;
  logic            [    ELEMS_W-1:0] h_elems_q;
  logic            [LLR_BYTES_W-1:0] llr_bytes_q;
  logic            [LLR_BYTES_W+1:0] llr_bytes_x3_q;
  // Running state of the job.
  logic            [     AXI_AW-1:0] h_addr_q;
  logic            [     AXI_AW-1:0] y_addr_q;
  logic            [     AXI_AW-1:0] llr_addr_q;
  logic            [   VCOUNT_W-1:0] vec_left_q;
  logic            [   VCOUNT_W-1:0] vec_first_q;
  logic            [        G_W-1:0] group_left_q;
  logic                              group_first_q;
  // The offered tile.
  logic            [       YT_W-1:0] nvec_q;
  logic            [       YT_W-1:0] nvec_d;
  logic                              group_last_q;
  logic                              job_last_q;
  logic            [    ELEMS_W-1:0] y_elems_q;
  logic            [    ELEMS_W-1:0] elems_q;
  logic            [    ELEMS_W-1:0] y_elems_d;
  // Address increments of the offered tile.
  logic            [   STRIDE_W+1:0] y_step;
  logic            [LLR_BYTES_W+1:0] llr_step;
  // Bandwidth cost of the next tile by part, and of the offered tile.
  logic            [LLR_BYTES_W+1:0] llr_tile_bytes;
  logic            [            3:0] y_off          [Y_PER_TILE];
  logic            [  BW_PART_W-1:0] y_vec_beats    [Y_PER_TILE];
  logic            [  BW_PART_W-1:0] y_sum_beats    [Y_PER_TILE];
  logic            [  BW_PART_W-1:0] bw_h_d;
  logic            [  BW_PART_W-1:0] bw_y_d;
  logic            [  BW_PART_W-1:0] bw_llr_d;
  logic            [  BW_PART_W-1:0] bw_h_q;
  logic            [  BW_PART_W-1:0] bw_y_q;
  logic            [  BW_PART_W-1:0] bw_llr_q;
  logic                              bw_status_q;

  assign load    = start_i;
  assign advance = (state_q == GEN_READY) & take_i;
  assign calc    = (state_q == GEN_CALC);

  // ---------------------------------------------------------------------------------------------
  // State and single-step credit.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      GEN_IDLE: begin
        if (load) begin
          state_d = GEN_CALC;
        end
      end
      GEN_CALC: begin
        state_d = GEN_READY;
      end
      GEN_READY: begin
        if (advance) begin
          state_d = job_last_q ? GEN_IDLE : GEN_CALC;
        end
      end
      default: begin
        state_d = GEN_IDLE;
      end
    endcase
    if (stop_i) begin
      state_d = GEN_IDLE;
    end
  end

  // Single-step applies while the ring's STEP_MODE is set, or while a job with the step flag is
  // in the generator (flag_step_q keeps the last job's flag once the generator is idle).
  assign step_on = single_step_i | (flag_step_q & (state_q != GEN_IDLE));

  // One step credit. A step pulse gives it, also while no tile waits (a second pulse while it
  // is held adds nothing); the dispatch of a tile uses it, and a pulse in that same cycle gives
  // the next one. Outside single-step, on an accepted abort and while the job is killed the
  // credit is dropped and a pulse has no effect.
  always_comb begin
    step_credit_d = step_credit_q;
    if (step_i) begin
      step_credit_d = 1'b1;
    end else if (advance) begin
      step_credit_d = 1'b0;
    end
    if (!step_on || abort_i || stop_i) begin
      step_credit_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= GEN_IDLE;
      step_credit_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      step_credit_q <= step_credit_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job constants, loaded at start.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (load) begin
      slot_q           <= start_slot_i;
      params_q         <= start_desc_i.params;
      params_q.llr_inv <= llr_inv_i;
      flag_step_q      <= start_desc_i.flags.step;
      flag_cap_q       <= start_desc_i.flags.capture;
      flag_wb_q        <= start_desc_i.flags.wb;
      g_q              <= start_desc_i.g;
      h_stride_q       <= start_desc_i.h_stride;
      y_stride_q       <= start_desc_i.y_stride;
      y_stride_x3_q    <= start_desc_i.y_stride_x3;
      y_run_q          <= start_desc_i.y_run;
      h_elems_q        <= start_desc_i.h_elems;
      llr_bytes_q      <= start_desc_i.llr_bytes;
      llr_bytes_x3_q   <= start_desc_i.llr_bytes_x3;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next tile: n = min(Y_PER_TILE, vectors left, vectors left in the group).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic [YT_W-1:0] vec_n;
    logic [YT_W-1:0] group_n;
    vec_n   = (vec_left_q < VCOUNT_W'(Y_PER_TILE)) ? vec_left_q[YT_W-1:0] : NvecMax;
    group_n = (group_left_q < G_W'(Y_PER_TILE)) ? group_left_q[YT_W-1:0] : NvecMax;
    nvec_d  = (vec_n < group_n) ? vec_n : group_n;
  end

  assign y_elems_d = vtm_mul3x3(nvec_d, params_q.nr);

  // Bandwidth cost of the next tile, in beats of AXI_DW / 8 bytes (register map, "Bandwidth
  // regulation"): the H fetch of a TILE_H tile, the y fetches (one run, or one fetch per vector
  // at y + j * Y_STRIDE), the tile's LLR bytes, and one beat for the status write of a job's
  // last tile with write-back. The per-vector y offsets need only the address bits below the
  // beat size, so j * Y_STRIDE uses the low bits of the per-job multiples.
  always_comb begin
    case (nvec_d)
      3'd1:    llr_tile_bytes = {2'b00, llr_bytes_q};
      3'd2:    llr_tile_bytes = {1'b0, llr_bytes_q, 1'b0};
      3'd3:    llr_tile_bytes = llr_bytes_x3_q;
      default: llr_tile_bytes = {llr_bytes_q, 2'b00};
    endcase
    y_off[0] = y_addr_q[3:0];
    y_off[1] = y_addr_q[3:0] + y_stride_q[3:0];
    y_off[2] = y_addr_q[3:0] + {y_stride_q[2:0], 1'b0};
    y_off[3] = y_addr_q[3:0] + y_stride_x3_q[3:0];
    for (int unsigned j = 0; j < Y_PER_TILE; j++) begin
      y_vec_beats[j] = vtm_bw_beats(y_off[j], 8'({params_q.nr, 2'b00}), LgBeat);
    end
    y_sum_beats[0] = y_vec_beats[0];
    for (int unsigned j = 1; j < Y_PER_TILE; j++) begin
      y_sum_beats[j] = y_sum_beats[j-1] + y_vec_beats[j];
    end
    bw_h_d = group_first_q ? vtm_bw_beats(h_addr_q[3:0], {h_elems_q, 2'b00}, LgBeat) : '0;
    if (y_run_q) begin
      bw_y_d = vtm_bw_beats(y_addr_q[3:0], {y_elems_d, 2'b00}, LgBeat);
    end else begin
      bw_y_d = y_sum_beats[2'(nvec_d-NvecOne)];
    end
    bw_llr_d = vtm_bw_beats(llr_addr_q[3:0], llr_tile_bytes, LgBeat);
  end

  always_ff @(posedge clk_i) begin
    if (calc) begin
      bw_h_q      <= bw_h_d;
      bw_y_q      <= bw_y_d;
      bw_llr_q    <= bw_llr_d;
      bw_status_q <= flag_wb_q & (vec_left_q == VCOUNT_W'(nvec_d));
    end
  end

  always_ff @(posedge clk_i) begin
    if (calc) begin
      nvec_q       <= nvec_d;
      job_last_q   <= (vec_left_q == VCOUNT_W'(nvec_d));
      group_last_q <= (group_left_q == G_W'(nvec_d)) || (vec_left_q == VCOUNT_W'(nvec_d));
      y_elems_q    <= y_elems_d;
      elems_q      <= (group_first_q ? h_elems_q : '0) + y_elems_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Running addresses and counts: loaded at start, advanced when a tile is taken.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    case (nvec_q)
      3'd1:    y_step = {2'b00, y_stride_q};
      3'd2:    y_step = {1'b0, y_stride_q, 1'b0};
      3'd3:    y_step = y_stride_x3_q;
      default: y_step = {y_stride_q, 2'b00};
    endcase
    case (nvec_q)
      3'd1:    llr_step = {2'b00, llr_bytes_q};
      3'd2:    llr_step = {1'b0, llr_bytes_q, 1'b0};
      3'd3:    llr_step = llr_bytes_x3_q;
      default: llr_step = {llr_bytes_q, 2'b00};
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      h_addr_q      <= start_desc_i.h_base;
      y_addr_q      <= start_desc_i.y_base;
      llr_addr_q    <= start_desc_i.llr_base;
      vec_left_q    <= start_desc_i.count;
      vec_first_q   <= '0;
      group_left_q  <= start_desc_i.g;
      group_first_q <= 1'b1;
    end else if (advance) begin
      y_addr_q      <= y_addr_q + AXI_AW'(y_step);
      llr_addr_q    <= llr_addr_q + AXI_AW'(llr_step);
      vec_left_q    <= vec_left_q - VCOUNT_W'(nvec_q);
      vec_first_q   <= vec_first_q + VCOUNT_W'(nvec_q);
      group_first_q <= group_last_q;
      if (group_last_q) begin
        h_addr_q     <= h_addr_q + AXI_AW'(h_stride_q);
        group_left_q <= g_q;
      end else begin
        group_left_q <= group_left_q - G_W'(nvec_q);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Offered tile.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    tile_o                = '0;
    tile_o.hdr.ctx        = CTX_W'(RING * CTX_PER_RING) | CTX_W'(slot_q);
    tile_o.hdr.ring       = RING_W'(RING);
    tile_o.hdr.kind       = group_first_q ? TILE_H : TILE_Y;
    tile_o.hdr.params     = params_q;
    tile_o.hdr.nvec       = nvec_q;
    tile_o.hdr.vec_first  = vec_first_q;
    tile_o.hdr.llr_addr   = llr_addr_q;
    tile_o.hdr.llr_bytes  = llr_bytes_q;
    tile_o.hdr.group_last = group_last_q;
    tile_o.hdr.job_last   = job_last_q;
    tile_o.hdr.capture    = flag_cap_q;
    tile_o.h_addr         = h_addr_q;
    tile_o.y_addr         = y_addr_q;
    tile_o.y_stride       = y_stride_q;
    tile_o.y_run          = y_run_q;
    tile_o.h_elems        = h_elems_q;
    tile_o.y_elems        = y_elems_q;
    tile_o.elems          = elems_q;
    tile_o.bw_h           = bw_h_q;
    tile_o.bw_y           = bw_y_q;
    tile_o.bw_llr         = bw_llr_q;
    tile_o.bw_status      = bw_status_q;
  end

  assign tile_req_o   = (state_q != GEN_IDLE) & ~stop_i & (~step_on | step_credit_q);
  assign tile_valid_o = (state_q == GEN_READY) & ~stop_i & (~step_on | step_credit_q);
  assign busy_o       = (state_q != GEN_IDLE);
  assign done_o       = advance & job_last_q;

endmodule
