// vtm_rep_im_pass: Im pass J of the rotation replay (the y part of pass IM J of the table).
// Function: its slice of the direction store, a vtm_ram_1r1w of REC_DEPTH entries holding, for
//   rows J .. NR_MAX-1, the 2D rotation of IM J (im[J][i]: direction bits and coarse flag) and
//   whether the pass rotates the row (J < nt and i < nr of the record), written when a record
//   arrives; and a 2D rotation processor (vtm_rep_rot2d) that rotates row beat i with im[J][i]
//   (micro-rotations, K2, output inverse coarse rotation, saturation to W) and passes every
//   other row unchanged. The entry is read once per vector, in the cycle before its row 0
//   enters the input register (pre_i); the read data holds for the vector's rows.
// Latency: REP_ROT2D_LAT (11) cycles from a row beat in the input register to the output
//   register; one row beat per cycle.
// Handshakes: none (the pipeline never stalls); the rows of a vector arrive on consecutive
//   cycles, vectors at least REP_BEATS cycles apart.
module vtm_rep_im_pass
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
    // Read notice: row 0 of a vector enters the input register at the next edge
    input  logic                     pre_i,
    input  logic         [REC_W-1:0] pre_rec_i,
    // Row beats in (the upstream output register)
    input  logic                     in_valid_i,
    input  vtm_rep_tag_t             in_tag_i,
    input  vtm_qr_cw_t               in_row_i,
    // Row beats out, registered
    output logic                     out_valid_o,
    output vtm_rep_tag_t             out_tag_o,
    output vtm_qr_cw_t               out_row_o
);

  localparam int unsigned Rows = NR_MAX - J;
  localparam int unsigned EntW = Rows * unsigned'($bits(vtm_rep_im_ent_t));
  localparam int unsigned TagW = unsigned'($bits(vtm_rep_tag_t));

  if (J >= NT_MAX) begin : gen_j_check
    $error("vtm_rep_im_pass: J must be below NT_MAX");
  end

  // RAM word: entry k is row J + k.
  typedef struct packed {vtm_rep_im_ent_t [Rows-1:0] row;} ent_t;

  ent_t            wr_ent;
  ent_t            rd_ent;
  vtm_rep_im_ent_t row_ent;

  // Entry of a record: row i = J + k.
  always_comb begin
    for (int unsigned k = 0; k < Rows; k++) begin
      wr_ent.row[k].act    = (NT_W'(J) < rec_i.nt) && (NR_W'(J + k) < rec_i.nr);
      wr_ent.row[k].coarse = rec_i.im[J][J+k].coarse;
      wr_ent.row[k].dir    = rec_i.im[J][J+k].dir;
    end
  end

  vtm_ram_1r1w #(
      .WIDTH(EntW),
      .DEPTH(REC_DEPTH)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (rec_we_i),
      .waddr_i(rec_waddr_i),
      .wdata_i(wr_ent),
      .re_i   (pre_i),
      .raddr_i(pre_rec_i[RecAW-1:0]),
      .rdata_o(rd_ent)
  );

  // The rotation of the row in the input register; rows above the pass's first row only.
  always_comb begin
    row_ent = '0;
    for (int unsigned k = 0; k < Rows; k++) begin
      if (in_tag_i.beat == REP_BEAT_W'(J + k)) begin
        row_ent = rd_ent.row[k];
      end
    end
  end

  vtm_rep_rot2d #(
      .TAG_W(TagW)
  ) u_rot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_act_i   (row_ent.act),
      .in_coarse_i(row_ent.coarse),
      .in_dir_i   (row_ent.dir),
      .in_x_i     (in_row_i.re),
      .in_y_i     (in_row_i.im),
      .in_tag_i   (in_tag_i),
      .out_valid_o(out_valid_o),
      .out_x_o    (out_row_o.re),
      .out_y_o    (out_row_o.im),
      .out_tag_o  (out_tag_o)
  );

  // The pass keeps only its own fields of the record; the entry index is narrower than the
  // tag's record field when REC_DEPTH < REC_DEPTH_MAX.
  logic unused_im_pass;
  assign unused_im_pass = ^{rec_i, pre_rec_i};

endmodule
