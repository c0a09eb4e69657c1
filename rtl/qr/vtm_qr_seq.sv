// vtm_qr_seq: operation sequencer of one tile slot in one compute stage (part of the stage
//   controller).
// Function: walks, in order, the passes of the pass table (QR_PASS_STAGE) that this stage runs
//   for the tile's (NR, NT), and presents one operation at a time. IM j: the vectorings of rows
//   j .. NR-1 (column j), then for each later H column and each y column the rotations of rows
//   j .. NR-1. RE j: the vectoring of column j (real parts), then for each later H column and
//   each y column the rotation of the real parts and of the imaginary parts. Column order:
//   j .. NT-1, then NT_MAX .. NT_MAX + nvec - 1. The operation's slot is set by the stage.
// Latency: start_i loads the tile; the first operation is valid in the next cycle, and each
//   take_i (the operation issued) presents the next one in the following cycle.
// Handshakes: op_valid_o / take_i (take only while valid); done_o once every operation issued.
module vtm_qr_seq
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter vtm_qr_stage_e STAGE = QR_S4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Tile start
    input  logic                  start_i,
    input  logic       [NR_W-1:0] start_nr_i,
    input  logic       [NT_W-1:0] start_nt_i,
    input  logic       [YT_W-1:0] start_nvec_i,
    // Operation stream
    output logic                  op_valid_o,
    output vtm_qr_op_t            op_o,
    input  logic                  take_i,
    output logic                  done_o
);

  logic                 active_q;
  logic [QR_PASS_W-1:0] pass_q;
  logic [QR_PASS_W-1:0] pass_last_q;
  logic [ QR_COL_W-1:0] col_q;
  logic [ QR_ROW_W-1:0] sub_q;
  logic [ QR_ROW_W-1:0] row_last_q;
  logic [ QR_COL_W-1:0] hcol_last_q;
  logic [ QR_COL_W-1:0] col_last_q;
  // Pass range of this stage for the starting tile.
  logic                 range_any;
  logic [QR_PASS_W-1:0] range_first;
  logic [QR_PASS_W-1:0] range_last;
  logic [ QR_ROW_W-1:0] cur_j;
  logic                 cur_re;
  logic                 cur_vec;
  logic                 col_end;
  logic [ QR_COL_W-1:0] col_next;
  logic [QR_PASS_W-1:0] pass_next;
  logic [ QR_ROW_W-1:0] next_j;

  always_comb begin
    logic [QR_PASS_W:0] npass;
    npass       = qr_num_passes(start_nr_i, start_nt_i);
    range_any   = 1'b0;
    range_first = '0;
    range_last  = '0;
    for (int unsigned p = 0; p < QR_PASS_MAX; p++) begin
      if ((p < npass) && (QR_PASS_STAGE[start_nr_i-1][start_nt_i-1][p] == STAGE)) begin
        if (!range_any) begin
          range_first = QR_PASS_W'(p);
        end
        range_any  = 1'b1;
        range_last = QR_PASS_W'(p);
      end
    end
  end

  assign cur_j = QR_ROW_W'(pass_q >> 1);
  assign cur_re = pass_q[0];
  assign cur_vec = (col_q == QR_COL_W'(cur_j));
  assign next_j = QR_ROW_W'((pass_q + 1'b1) >> 1);
  assign pass_next = pass_q + 1'b1;
  assign col_next = (col_q == hcol_last_q) ? QR_COL_W'(NT_MAX) : col_q + 1'b1;

  // The column is finished with this operation.
  always_comb begin
    if (!cur_re) begin
      col_end = (sub_q == row_last_q);
    end else begin
      col_end = cur_vec || (sub_q != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      pass_q      <= '0;
      pass_last_q <= '0;
      col_q       <= '0;
      sub_q       <= '0;
      row_last_q  <= '0;
      hcol_last_q <= '0;
      col_last_q  <= '0;
    end else if (start_i) begin
      active_q    <= range_any;
      pass_q      <= range_first;
      pass_last_q <= range_last;
      col_q       <= range_first >> 1;
      sub_q       <= range_first[0] ? '0 : QR_ROW_W'(range_first >> 1);
      row_last_q  <= QR_ROW_W'(start_nr_i - 1'b1);
      hcol_last_q <= start_nt_i - 1'b1;
      col_last_q  <= QR_COL_W'(NT_MAX) + start_nvec_i - 1'b1;
    end else if (active_q && take_i) begin
      if (!col_end) begin
        sub_q <= cur_re ? QR_ROW_W'(1) : sub_q + 1'b1;
      end else if (col_q != col_last_q) begin
        col_q <= col_next;
        sub_q <= cur_re ? '0 : cur_j;
      end else if (pass_q != pass_last_q) begin
        pass_q <= pass_next;
        col_q  <= QR_COL_W'(next_j);
        sub_q  <= pass_next[0] ? '0 : next_j;
      end else begin
        active_q <= 1'b0;
      end
    end
  end

  always_comb begin
    op_o        = '0;
    op_o.pass   = pass_q;
    op_o.kind   = cur_re ? QR_OP_RE : QR_OP_IM;
    op_o.vec    = cur_vec;
    op_o.col    = col_q;
    op_o.row    = cur_re ? cur_j : sub_q;
    op_o.part   = cur_re & sub_q[0];
    op_o.set    = cur_re ? QR_SET_W'(QR_SET_RE) : sub_q;
    op_o.coarse = 1'b0;
  end

  assign op_valid_o = active_q;
  assign done_o     = ~active_q;

endmodule
