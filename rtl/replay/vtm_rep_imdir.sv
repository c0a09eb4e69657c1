// vtm_rep_imdir: direction store slice of Im pass J of the rotation replay.
// Function: a vtm_ram_1r1w of REC_DEPTH entries holding, for rows J .. NR_MAX-1, the 2D rotation
//   of IM J (im[J][i]: direction bits and coarse flag) and whether the pass rotates the row
//   (J < nt and i < nr of the record), written in the cycle a record arrives. The entry of a
//   vector is read once (pre_i, with its entry on pre_rec_i), in the cycle before the vector's
//   first row beat of the pass enters its processor; the read data holds for its rows. For the
//   row of the beat at the processor's input (beat_i) it gives that row's rotation; a row below
//   J gets none.
// Latency: one cycle from pre_i to the read data; the row selection is combinational.
// Handshakes: none.
module vtm_rep_imdir
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter  int unsigned J         = 0,
    parameter  int unsigned REC_DEPTH = 8,
    localparam int unsigned RecAW     = $clog2(REC_DEPTH)
) (
    input  logic                             clk_i,
    // Record write
    input  logic                             rec_we_i,
    input  logic            [     RecAW-1:0] rec_waddr_i,
    input  vtm_dirrec_t                      rec_i,
    // Read of a vector's entry
    input  logic                             pre_i,
    input  logic            [     REC_W-1:0] pre_rec_i,
    // Row of the beat at the processor's input, and its rotation
    input  logic            [REP_BEAT_W-1:0] beat_i,
    output vtm_rep_im_ent_t                  ent_o
);

  localparam int unsigned Rows = NR_MAX - J;
  localparam int unsigned EntW = Rows * unsigned'($bits(vtm_rep_im_ent_t));

  if (J >= NT_MAX) begin : gen_j_check
    $error("vtm_rep_imdir: J must be below NT_MAX");
  end

  // RAM word: entry k is row J + k.
  typedef struct packed {vtm_rep_im_ent_t [Rows-1:0] row;} ent_t;

  ent_t wr_ent;
  ent_t rd_ent;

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

  always_comb begin
    ent_o = '0;
    for (int unsigned k = 0; k < Rows; k++) begin
      if (beat_i == REP_BEAT_W'(J + k)) begin
        ent_o = rd_ent.row[k];
      end
    end
  end

  // The slice keeps only its own fields of the record; the entry index is narrower than the
  // tag's record field when REC_DEPTH < REC_DEPTH_MAX.
  logic unused_imdir;
  assign unused_imdir = ^{rec_i, pre_rec_i};

endmodule
