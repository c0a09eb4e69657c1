// vtm_qr_bank: register bank of one QR engine stage (the thesis's RegBank), SLOTS tile slots.
// Function: per slot the tile's working matrix (H in columns 0 .. NT_MAX-1, y vector v in column
//   NT_MAX + v, W words), a tag per real word (the number of passes applied to it, so an
//   operation of pass p may read a word whose tag is p), and the tile's header, error flag and
//   direction record. Writes: a whole slot from the previous stage (load, one cycle), and per
//   cycle one column write from this stage's processor (own) and one forwarded from the
//   previous stage (fwd); the two never write the same word in one cycle, and a forwarded word
//   overrides the load of its slot in the load cycle. A vectoring's write also sets its
//   direction record field. Read: one column of one slot (the operand multiplexers), and every
//   slot in full (the hand-over to the next stage).
// Latency: writes are visible in the next cycle. Handshakes: none.
module vtm_qr_bank
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter  int unsigned SLOTS = 2,
    localparam int unsigned SlotW = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input  logic                                           clk_i,
    // Whole-slot load from the previous stage
    input  logic                                           load_valid_i,
    input  logic         [   SlotW-1:0]                    load_slot_i,
    input  vtm_qr_mat_t                                    load_mat_i,
    input  vtm_qr_tags_t                                   load_tags_i,
    input  vtm_qr_meta_t                                   load_meta_i,
    // Column writes
    input  vtm_qr_wr_t                                     wr_own_i,
    input  vtm_qr_wr_t                                     wr_fwd_i,
    // Column read for the operand multiplexers
    input  logic         [   SlotW-1:0]                    rd_slot_i,
    input  logic         [QR_COL_W-1:0]                    rd_col_i,
    output vtm_qr_cw_t   [  NR_MAX-1:0]                    rd_data_o,
    output logic         [  NR_MAX-1:0][1:0][QR_TAG_W-1:0] rd_tags_o,
    // Full contents
    output vtm_qr_mat_t  [   SLOTS-1:0]                    mat_o,
    output vtm_qr_tags_t [   SLOTS-1:0]                    tags_o,
    output vtm_qr_meta_t [   SLOTS-1:0]                    meta_o
);

  vtm_qr_mat_t  [SLOTS-1:0] mat_q;
  vtm_qr_tags_t [SLOTS-1:0] tags_q;
  vtm_qr_meta_t [SLOTS-1:0] meta_q;


  // Matrix words and their tags.
  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot
    for (genvar c = 0; c < QR_COLS; c++) begin : gen_col
      for (genvar r = 0; r < NR_MAX; r++) begin : gen_row
        for (genvar p = 0; p < 2; p++) begin : gen_part
          logic                     load;
          logic                     own;
          logic                     fwd;
          vtm_qr_w_t                word_d;
          logic      [QR_TAG_W-1:0] tag_d;
          assign own = wr_own_i.valid && (int'(wr_own_i.slot) == s) && (int'(wr_own_i.col) == c)
                       && wr_own_i.we[r][p];
          assign fwd = wr_fwd_i.valid && (int'(wr_fwd_i.slot) == s) && (int'(wr_fwd_i.col) == c)
                       && wr_fwd_i.we[r][p];
          assign load = load_valid_i && (int'(load_slot_i) == s);
          always_comb begin
            if (own) begin
              word_d = (p == 0) ? wr_own_i.data[r].re : wr_own_i.data[r].im;
              tag_d  = wr_own_i.tag;
            end else if (fwd) begin
              word_d = (p == 0) ? wr_fwd_i.data[r].re : wr_fwd_i.data[r].im;
              tag_d  = wr_fwd_i.tag;
            end else begin
              word_d = (p == 0) ? load_mat_i[c][r].re : load_mat_i[c][r].im;
              tag_d  = load_tags_i[c][r][p];
            end
          end
          vtm_qr_w_t                word_q;
          logic      [QR_TAG_W-1:0] tag_q;
          always_ff @(posedge clk_i) begin
            if (own || fwd || load) begin
              word_q <= word_d;
              tag_q  <= tag_d;
            end
          end
          if (p == 0) begin : gen_re
            assign mat_q[s][c][r].re = word_q;
          end else begin : gen_im
            assign mat_q[s][c][r].im = word_q;
          end
          assign tags_q[s][c][r][p] = tag_q;
        end
      end
    end

    // Header, error flag and direction record: loaded with the slot; a vectoring's write sets
    // its record field (IM j row i, or RE j).
    always_ff @(posedge clk_i) begin
      if (load_valid_i && (int'(load_slot_i) == s)) begin
        meta_q[s] <= load_meta_i;
      end
      if (wr_fwd_i.valid && wr_fwd_i.rec_we && (int'(wr_fwd_i.slot) == s)) begin
        if (wr_fwd_i.rec_pass[0] == 1'b0) begin
          meta_q[s].rec.im[wr_fwd_i.rec_pass[QR_PASS_W-1:1]][wr_fwd_i.rec_row] <=
              vtm_qr_im_dir_t'(wr_fwd_i.rec_dir[CORDIC_2D_ITER:0]);
        end else begin
          meta_q[s].rec.re[wr_fwd_i.rec_pass[QR_PASS_W-1:1]] <= wr_fwd_i.rec_dir;
        end
      end
      if (wr_own_i.valid && wr_own_i.rec_we && (int'(wr_own_i.slot) == s)) begin
        if (wr_own_i.rec_pass[0] == 1'b0) begin
          meta_q[s].rec.im[wr_own_i.rec_pass[QR_PASS_W-1:1]][wr_own_i.rec_row] <=
              vtm_qr_im_dir_t'(wr_own_i.rec_dir[CORDIC_2D_ITER:0]);
        end else begin
          meta_q[s].rec.re[wr_own_i.rec_pass[QR_PASS_W-1:1]] <= wr_own_i.rec_dir;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NR_MAX; r++) begin
      rd_data_o[r] = mat_q[rd_slot_i][rd_col_i][r];
      rd_tags_o[r] = tags_q[rd_slot_i][rd_col_i][r];
    end
  end

  assign mat_o  = mat_q;
  assign tags_o = tags_q;
  assign meta_o = meta_q;

endmodule
