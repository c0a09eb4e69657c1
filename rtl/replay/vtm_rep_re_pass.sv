// vtm_rep_re_pass: Re pass J of the rotation replay (the y part of pass RE J of the table).
// Function: a corner turn from row beats to part beats (vtm_rep_turn_rp), its slice of the
//   direction store, a Re-pass processor for up to MAXM = NR_MAX-1-J annihilated components
//   that rotates the real vector of rows J .. NR_MAX-1 of each part beat (vtm_rep_rotre for
//   MAXM >= 2, vtm_rep_rot2d for MAXM = 1), and the turn back to row beats (vtm_rep_turn_pr).
//   The store is a vtm_ram_1r1w of REC_DEPTH entries written when a record arrives: the mode
//   (the pass's m = nr-1-J for the record's size, REP_RE_NONE when the size has no RE J) and
//   re[J]'s direction bits in stage order (4D: dir[n] on stage n; Householder 3D and 2D on a 4D
//   processor: dir[rep_re_step(n)] on stage n). It is read once per vector, in the cycle before
//   the vector's real part beat enters the processor; the read data holds for both part beats.
//   Rows 0 .. J-1 travel beside the processor unchanged, in its tag.
// Latency: rep_re_pass_lat(J) cycles from row 0 in the input register to row 0 in the output
//   register (turn REP_BEATS, processor rep_rotre_lat(MAXM), turn back 2).
// Handshakes: none (the pipeline never stalls); the rows of a vector arrive on consecutive
//   cycles, vectors at least REP_BEATS cycles apart. pre_o tells the next Im pass that row 0
//   of a vector enters the output register at the next edge.
module vtm_rep_re_pass
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter int unsigned J = 0,
    parameter int unsigned REC_DEPTH = 8,
    localparam int unsigned RecAW = $clog2(REC_DEPTH)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Record write (direction store)
    input  logic                     rec_we_i,
    input  logic         [RecAW-1:0] rec_waddr_i,
    input  vtm_dirrec_t              rec_i,
    // Row beats in (the upstream output register)
    input  logic                     in_valid_i,
    input  vtm_rep_tag_t             in_tag_i,
    input  vtm_qr_cw_t               in_row_i,
    // Read notice for the next Im pass
    output logic                     pre_o,
    output logic         [REC_W-1:0] pre_rec_o,
    // Row beats out, registered
    output logic                     out_valid_o,
    output vtm_rep_tag_t             out_tag_o,
    output vtm_qr_cw_t               out_row_o
);

  localparam int unsigned MaxM = NR_MAX - 1 - J;
  localparam int unsigned Lanes = MaxM + 1;
  // Direction bits per register stage and stages: the 2D processor takes one bit per
  // micro-rotation, the others MaxM bits per stage.
  localparam int unsigned DirStages = (MaxM >= 2) ? rep_re_stages(MaxM) : CORDIC_2D_ITER;
  localparam int unsigned DirW = DirStages * MaxM;
  localparam int unsigned EntW = unsigned'($bits(vtm_rep_re_mode_e)) + DirW;
  localparam int unsigned TagW = unsigned'($bits(vtm_rep_tag_t));
  // Rows 0 .. J-1 travel in the processor's tag (at least one bit wide).
  localparam int unsigned LowW = (J > 0) ? J * QR_W : 1;
  localparam int unsigned PTagW = TagW + LowW;

  if ((MaxM < 1) || (MaxM > 3)) begin : gen_m_check
    $error("vtm_rep_re_pass: NR_MAX-1-J must be 1 .. 3 (larger Re passes split in the table)");
  end

  typedef logic [DirStages-1:0][MaxM-1:0] dir_t;

  typedef struct packed {
    vtm_rep_re_mode_e mode;
    dir_t             dir;
  } ent_t;

  // Entry of a record.
  ent_t wr_ent;
  int   wr_m;

  always_comb begin
    wr_m = int'(rec_i.nr) - 1 - int'(J);
    wr_ent.mode = REP_RE_NONE;
    if ((NT_W'(J) < rec_i.nt) && (wr_m >= 1)) begin
      wr_ent.mode = vtm_rep_re_mode_e'(wr_m[1:0]);
    end
    wr_ent.dir = '0;
    for (int unsigned n = 0; n < DirStages; n++) begin
      if (MaxM == 1) begin
        wr_ent.dir[n][0] = rec_i.re[J].dir[n][0];
      end else if ((MaxM == 3) && (wr_ent.mode != REP_RE_4D)) begin
        if (rep_re_step(MaxM, n) >= 0) begin
          for (int unsigned b = 0; b < 2; b++) begin
            wr_ent.dir[n][b] = rec_i.re[J].dir[rep_re_step(MaxM, n)][b];
          end
        end
      end else begin
        for (int unsigned b = 0; b < MaxM; b++) begin
          wr_ent.dir[n][b] = rec_i.re[J].dir[n][b];
        end
      end
    end
  end

  // Corner turn in.
  logic                      tp_valid;
  vtm_rep_tag_t              tp_tag;
  vtm_rep_part_t             tp_part;
  logic                      tp_pre;
  logic          [REC_W-1:0] tp_pre_rec;

  vtm_rep_turn_rp u_turn_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_tag_i   (in_tag_i),
      .in_row_i   (in_row_i),
      .pre_o      (tp_pre),
      .pre_rec_o  (tp_pre_rec),
      .out_valid_o(tp_valid),
      .out_tag_o  (tp_tag),
      .out_part_o (tp_part)
  );

  ent_t rd_ent;

  vtm_ram_1r1w #(
      .WIDTH(EntW),
      .DEPTH(REC_DEPTH)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (rec_we_i),
      .waddr_i(rec_waddr_i),
      .wdata_i(wr_ent),
      .re_i   (tp_pre),
      .raddr_i(tp_pre_rec[RecAW-1:0]),
      .rdata_o(rd_ent)
  );

  // Processor: rows J .. NR_MAX-1 rotate, rows 0 .. J-1 travel in the tag.
  logic          [PTagW-1:0] p_in_tag;
  logic          [PTagW-1:0] p_out_tag;
  logic                      p_valid;
  vtm_qr_w_t     [Lanes-1:0] p_out_x;
  vtm_rep_part_t             p_part;
  vtm_rep_tag_t              p_tag;

  if (J > 0) begin : gen_low
    vtm_qr_w_t [J-1:0] low_in;
    vtm_qr_w_t [J-1:0] low_out;
    for (genvar r = 0; r < J; r++) begin : gen_row
      assign low_in[r] = tp_part[r];
      assign p_part[r] = low_out[r];
    end
    assign p_in_tag = {low_in, tp_tag};
    assign {low_out, p_tag} = p_out_tag;
  end else begin : gen_no_low
    assign p_in_tag = {1'b0, tp_tag};
    assign p_tag = p_out_tag[TagW-1:0];
    logic unused_low;
    assign unused_low = p_out_tag[PTagW-1];
  end

  for (genvar k = 0; k < Lanes; k++) begin : gen_lane_out
    assign p_part[J+k] = p_out_x[k];
  end

  if (MaxM >= 2) begin : gen_rotre
    vtm_rep_rotre #(
        .MAXM (MaxM),
        .TAG_W(PTagW)
    ) u_rot (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (tp_valid),
        .in_mode_i  (rd_ent.mode),
        .in_dir_i   (rd_ent.dir),
        .in_x_i     (tp_part[NR_MAX-1:J]),
        .in_tag_i   (p_in_tag),
        .out_valid_o(p_valid),
        .out_x_o    (p_out_x),
        .out_tag_o  (p_out_tag)
    );
  end else begin : gen_rot2d
    vtm_rep_rot2d #(
        .TAG_W(PTagW)
    ) u_rot (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (tp_valid),
        .in_act_i   (rd_ent.mode == REP_RE_2D),
        .in_coarse_i(1'b0),
        .in_dir_i   (rd_ent.dir),
        .in_x_i     (tp_part[J]),
        .in_y_i     (tp_part[J+1]),
        .in_tag_i   (p_in_tag),
        .out_valid_o(p_valid),
        .out_x_o    (p_out_x[0]),
        .out_y_o    (p_out_x[1]),
        .out_tag_o  (p_out_tag)
    );
  end

  // Corner turn out.
  vtm_rep_turn_pr u_turn_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (p_valid),
      .in_tag_i   (p_tag),
      .in_part_i  (p_part),
      .pre_o      (pre_o),
      .pre_rec_o  (pre_rec_o),
      .out_valid_o(out_valid_o),
      .out_tag_o  (out_tag_o),
      .out_row_o  (out_row_o)
  );

  // The pass keeps only its own fields of the record; the entry index is narrower than the
  // tag's record field when REC_DEPTH < REC_DEPTH_MAX.
  logic unused_re_pass;
  assign unused_re_pass = ^{rec_i, tp_pre_rec, wr_m};

endmodule
