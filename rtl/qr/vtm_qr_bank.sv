// vtm_qr_bank: the QR engine's register bank (the thesis's RegBank), shared by its stages.
// Function: SLOTS tile slots. Per slot the tile's working matrix (H in columns 0 .. NT_MAX-1, y
//   vector v in column NT_MAX + v, W words), a tag per real word (the number of passes applied to
//   it, so an operation of pass p may read a word whose tag is p), and the tile's header, error
//   flag and direction record (flops only for the record bits some size sets, qr_rec_mask). A
//   tile keeps its slot from its first element until the output controller has converted it:
//   the stages hand each other the slot index, never the data. The input controller claims the
//   lowest free slot (tags cleared, header and record set); the output controller releases it.
//   Writes: per cycle one column from each of the four processors (writer k is stage S(k+1));
//   they never write the same word in one cycle (the checker asserts it). A vectoring's write
//   also sets its direction record field; a field is wired only to the processors of the stages
//   that run its pass for some size (QR_PASS_STAGE). Read: every slot in full, to the read ports
//   (vtm_qr_bank_rd) and the output controller's header and record copies.
// Latency: writes, claims and releases are visible in the next cycle. Handshakes: none.
module vtm_qr_bank
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = QR_BANK_SLOTS
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Slot claim by the input controller, release by the output controller
    output logic                          free_any_o,
    output logic         [ QR_SLOT_W-1:0] free_slot_o,
    input  logic                          claim_valid_i,
    input  vtm_qr_meta_t                  claim_meta_i,
    input  logic                          release_valid_i,
    input  logic         [ QR_SLOT_W-1:0] release_slot_i,
    // Result writes of the processors of S1 .. S4
    input  vtm_qr_wr_t   [QR_WRITERS-1:0] wr_i,
    // Contents
    output vtm_qr_mat_t  [     SLOTS-1:0] mat_o,
    output vtm_qr_tags_t [     SLOTS-1:0] tags_o,
    output vtm_qr_meta_t [     SLOTS-1:0] meta_o,
    output logic         [     SLOTS-1:0] busy_o
);

  if ((SLOTS < 2) || (SLOTS > QR_SLOT_MAX)) begin : gen_check
    $error("vtm_qr_bank: SLOTS must be 2 .. QR_SLOT_MAX");
  end

  localparam vtm_dirrec_t RecMask = qr_rec_mask();

  logic [SLOTS-1:0] busy_q;
  logic [SLOTS-1:0] claim;

  // Lowest free slot.
  always_comb begin
    free_any_o  = 1'b0;
    free_slot_o = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!busy_q[s]) begin
        free_any_o  = 1'b1;
        free_slot_o = QR_SLOT_W'(unsigned'(s));
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      claim[s] = claim_valid_i && (free_slot_o == QR_SLOT_W'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (claim[s]) begin
          busy_q[s] <= 1'b1;
        end else if (release_valid_i && (release_slot_i == QR_SLOT_W'(s))) begin
          busy_q[s] <= 1'b0;
        end
      end
    end
  end

  assign busy_o = busy_q;

  // Matrix words and their tags: the writer that hits the word (at most one), or a claim, which
  // clears the tag (the words themselves are all written by S1 before any other stage reads
  // them).
  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot
    for (genvar c = 0; c < QR_COLS; c++) begin : gen_col
      for (genvar r = 0; r < NR_MAX; r++) begin : gen_row
        for (genvar p = 0; p < 2; p++) begin : gen_part
          logic      [QR_WRITERS-1:0] hit;
          vtm_qr_w_t                  word_d;
          logic      [  QR_TAG_W-1:0] tag_d;
          vtm_qr_w_t                  word_q;
          logic      [  QR_TAG_W-1:0] tag_q;
          always_comb begin
            word_d = '0;
            tag_d  = '0;
            for (int unsigned k = 0; k < QR_WRITERS; k++) begin
              hit[k] = wr_i[k].valid && (int'(wr_i[k].slot) == s) && (int'(wr_i[k].col) == c)
                       && wr_i[k].we[r][p];
              if (hit[k]) begin
                word_d = (p == 0) ? wr_i[k].data[r].re : wr_i[k].data[r].im;
                tag_d  = wr_i[k].tag;
              end
            end
          end
          always_ff @(posedge clk_i) begin
            if (hit != '0) begin
              word_q <= word_d;
            end
          end
          always_ff @(posedge clk_i) begin
            if (claim[s]) begin
              tag_q <= '0;
            end else if (hit != '0) begin
              tag_q <= tag_d;
            end
          end
          if (p == 0) begin : gen_re
            assign mat_o[s][c][r].re = word_q;
          end else begin : gen_im
            assign mat_o[s][c][r].im = word_q;
          end
          assign tags_o[s][c][r][p] = tag_q;
        end
      end
    end

    // Header, error flag and sizes: set by the claim.
    vtm_tile_hdr_t                           hdr_q;
    logic                                    err_q;
    logic           [  NR_W-1:0]             nr_q;
    logic           [  NT_W-1:0]             nt_q;
    vtm_qr_im_dir_t [NT_MAX-1:0][NR_MAX-1:0] im_q;
    vtm_qr_re_dir_t [NT_MAX-1:0]             re_q;

    always_ff @(posedge clk_i) begin
      if (claim[s]) begin
        hdr_q <= claim_meta_i.hdr;
        err_q <= claim_meta_i.err;
        nr_q  <= claim_meta_i.rec.nr;
        nt_q  <= claim_meta_i.rec.nt;
      end
    end

    // Direction record fields: cleared by the claim, set by a vectoring of their pass (IM j row
    // i: pass 2j; RE j: pass 2j + 1) from a processor whose stage runs that pass.
    for (genvar j = 0; j < NT_MAX; j++) begin : gen_rec_j
      for (genvar i = 0; i < NR_MAX; i++) begin : gen_rec_im
        always_ff @(posedge clk_i) begin
          if (claim[s]) begin
            im_q[j][i] <= claim_meta_i.rec.im[j][i];
          end else begin
            for (int unsigned k = 0; k < QR_WRITERS; k++) begin
              if (qr_pass_in_stage(
                      2 * j, vtm_qr_stage_e'(k)
                  ) && wr_i[k].valid && wr_i[k].rec_we && (int'(wr_i[k].slot) == s) &&
                      (int'(wr_i[k].rec_pass) == 2 * j) && (int'(wr_i[k].rec_row) == i)) begin
                im_q[j][i] <= vtm_qr_im_dir_t'(wr_i[k].rec_dir[CORDIC_2D_ITER:0]);
              end
            end
          end
        end
      end
      if (unsigned'(2 * j + 1) < QR_PASS_MAX) begin : gen_rec_re
        always_ff @(posedge clk_i) begin
          if (claim[s]) begin
            re_q[j] <= claim_meta_i.rec.re[j];
          end else begin
            for (int unsigned k = 0; k < QR_WRITERS; k++) begin
              if (qr_pass_in_stage(
                      2 * j + 1, vtm_qr_stage_e'(k)
                  ) && wr_i[k].valid && wr_i[k].rec_we && (int'(wr_i[k].slot) == s) &&
                      (int'(wr_i[k].rec_pass) == 2 * j + 1)) begin
                re_q[j] <= wr_i[k].rec_dir;
              end
            end
          end
        end
      end else begin : gen_rec_re_none
        // RE NT_MAX-1 exists for no size (NR_MAX = NT_MAX ends with IM NT_MAX-1).
        always_ff @(posedge clk_i) begin
          if (claim[s]) begin
            re_q[j] <= claim_meta_i.rec.re[j];
          end
        end
      end
    end

    // Record bits no size sets read as 0, so their flops are removed (qr_rec_mask).
    always_comb begin
      meta_o[s].hdr    = hdr_q;
      meta_o[s].err    = err_q;
      meta_o[s].rec.nr = nr_q;
      meta_o[s].rec.nt = nt_q;
      meta_o[s].rec.im = im_q & RecMask.im;
      meta_o[s].rec.re = re_q & RecMask.re;
    end
  end

endmodule
