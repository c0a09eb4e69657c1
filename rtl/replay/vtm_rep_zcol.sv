// vtm_rep_zcol: z stage of the rotation replay.
// Function: each row of a vector leaves the pipeline when it is final (row j after RE j, row 3
//   after IM 3), as a complex W word, and is converted to Q5.10 there, z[i] = sat(rs(w, 5), 16)
//   on both parts. Rows 0 .. 2 wait in in-order stores (vtm_rep_zfifo, as many entries as the
//   schedule puts vectors between the row's end and row 3's, plus one) until row 3 is final;
//   one cycle later the vector's z (vtm_zvec_t, every entry at and above the record's nt set
//   to 0) is presented with done_o. The record's nt is kept per entry in a vtm_ram_1r1w
//   written when a record arrives and read in the cycle row 3 is final (nt_pre_i; the entry is
//   not rewritten while a vector of its group is inside).
// Latency: done_o one cycle after row 3 is final (fin3_valid_i).
// Handshakes: none (the pipeline never stalls); done_o is a single-cycle pulse per vector.
module vtm_rep_zcol
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter  int unsigned REC_DEPTH = 8,
    localparam int unsigned RecAW     = $clog2(REC_DEPTH)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Record write
    input  logic                    rec_we_i,
    input  logic        [RecAW-1:0] rec_waddr_i,
    input  vtm_dirrec_t             rec_i,
    // Read of the vector's nt, in the cycle row 3 is final
    input  logic                    nt_pre_i,
    input  logic        [REC_W-1:0] nt_pre_rec_i,
    // Final rows
    input  logic                    fin0_valid_i,
    input  vtm_qr_cw_t              fin0_row_i,
    input  logic                    fin1_valid_i,
    input  vtm_qr_cw_t              fin1_row_i,
    input  logic                    fin2_valid_i,
    input  vtm_qr_cw_t              fin2_row_i,
    input  logic                    fin3_valid_i,
    input  vtm_qr_cw_t              fin3_row_i,
    // Completed vector
    output logic                    done_o,
    output vtm_zvec_t               done_z_o
);

  // Vectors between a row's write and its read (at row 3's final cycle), plus one (19, 9, 3:
  // vectors issue at least REP_BEATS cycles apart).
  localparam int unsigned Depth0 = (REP_T_Z3 - REP_T_Z0) / REP_BEATS + 1;
  localparam int unsigned Depth1 = (REP_T_Z3 - REP_T_Z1) / REP_BEATS + 1;
  localparam int unsigned Depth2 = (REP_T_Z3 - REP_T_Z2) / REP_BEATS + 1;

  if (NT_MAX != 4) begin : gen_size_check
    $error("vtm_rep_zcol: the z stage has the four rows of NT_MAX = 4");
  end

  function automatic vtm_rz_cplx_t conv(input vtm_qr_cw_t w);
    vtm_rz_cplx_t c;
    c.re = rep_conv_z(w.re);
    c.im = rep_conv_z(w.im);
    return c;
  endfunction

  logic         [NT_W-1:0] nt_rd;
  vtm_rz_cplx_t            r0;
  vtm_rz_cplx_t            r1;
  vtm_rz_cplx_t            r2;
  vtm_rz_cplx_t            z3_q;
  logic                    done_q;

  vtm_ram_1r1w #(
      .WIDTH(NT_W),
      .DEPTH(REC_DEPTH)
  ) u_nt (
      .clk_i  (clk_i),
      .we_i   (rec_we_i),
      .waddr_i(rec_waddr_i),
      .wdata_i(rec_i.nt),
      .re_i   (nt_pre_i),
      .raddr_i(nt_pre_rec_i[RecAW-1:0]),
      .rdata_o(nt_rd)
  );

  vtm_rep_zfifo #(
      .DEPTH(Depth0),
      .WIDTH(unsigned'($bits(vtm_rz_cplx_t)))
  ) u_z0 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .wr_i   (fin0_valid_i),
      .wdata_i(conv(fin0_row_i)),
      .rd_i   (fin3_valid_i),
      .rdata_o(r0)
  );

  vtm_rep_zfifo #(
      .DEPTH(Depth1),
      .WIDTH(unsigned'($bits(vtm_rz_cplx_t)))
  ) u_z1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .wr_i   (fin1_valid_i),
      .wdata_i(conv(fin1_row_i)),
      .rd_i   (fin3_valid_i),
      .rdata_o(r1)
  );

  vtm_rep_zfifo #(
      .DEPTH(Depth2),
      .WIDTH(unsigned'($bits(vtm_rz_cplx_t)))
  ) u_z2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .wr_i   (fin2_valid_i),
      .wdata_i(conv(fin2_row_i)),
      .rd_i   (fin3_valid_i),
      .rdata_o(r2)
  );

  always_ff @(posedge clk_i) begin
    if (fin3_valid_i) begin
      z3_q <= conv(fin3_row_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= fin3_valid_i;
    end
  end

  always_comb begin
    done_z_o[0] = r0;
    done_z_o[1] = r1;
    done_z_o[2] = r2;
    done_z_o[3] = z3_q;
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      if (NT_W'(i) >= nt_rd) begin
        done_z_o[i] = '0;
      end
    end
  end

  assign done_o = done_q;

  // Only nt of the record is kept here; the entry index is narrower than the tag's record
  // field when REC_DEPTH < REC_DEPTH_MAX.
  logic unused_zcol;
  assign unused_zcol = ^{rec_i, nt_pre_rec_i};

endmodule
