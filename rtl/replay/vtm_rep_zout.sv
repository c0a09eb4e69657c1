// vtm_rep_zout: z output stage of the rotation replay.
// Function: converts row beat i of a vector (the W words of Q^H y after the last pass) to
//   Q5.10, z[i] = sat(rs(w, 5), 16) on the real and the imaginary part, and gathers the rows;
//   one cycle after the last row it presents the vector's z (vtm_zvec_t) with done_o, every
//   entry at and above the record's nt set to 0. The record's nt is kept per entry in a
//   vtm_ram_1r1w written when a record arrives and read when the vector's row 0 arrives; the
//   read data holds until the next vector's row 0, which comes after done_o.
// Latency: done_o REP_BEATS cycles after row 0 in the input register (one after the last row).
// Handshakes: none (the pipeline never stalls); done_o is a single-cycle pulse per vector.
module vtm_rep_zout
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter int unsigned REC_DEPTH = 8,
    localparam int unsigned RecAW = $clog2(REC_DEPTH)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Record write
    input  logic                     rec_we_i,
    input  logic         [RecAW-1:0] rec_waddr_i,
    input  vtm_dirrec_t              rec_i,
    // Row beats in (the upstream output register)
    input  logic                     in_valid_i,
    input  vtm_rep_tag_t             in_tag_i,
    input  vtm_qr_cw_t               in_row_i,
    // Completed vector
    output logic                     done_o,
    output vtm_zvec_t                done_z_o
);

  localparam int unsigned ZW = QR_W - QR_Z_SHIFT + 1;

  typedef logic signed [RZ_W-1:0] rz_t;

  localparam rz_t RzMax = rz_t'(2 ** (RZ_W - 1) - 1);
  localparam rz_t RzMin = rz_t'(-(2 ** (RZ_W - 1)));

  // z = sat(rs(w, 5), 16). The rounding bit enters zero-extended: unsigned' keeps every tool
  // from extending its sign.
  function automatic rz_t conv_z(input vtm_qr_w_t w);
    logic signed [ZW-1:0] t;
    t = ZW'(w >>> QR_Z_SHIFT) + signed'(ZW'(unsigned'(w[QR_Z_SHIFT-1])));
    if (t > ZW'(2 ** (RZ_W - 1) - 1)) begin
      return RzMax;
    end else if (t < -ZW'(2 ** (RZ_W - 1))) begin
      return RzMin;
    end
    return signed'(t[RZ_W-1:0]);
  endfunction

  logic      [NT_W-1:0] nt_rd;
  vtm_zvec_t            z_q;
  logic                 done_q;
  logic                 row0_in;

  assign row0_in = in_valid_i && (in_tag_i.beat == '0);

  vtm_ram_1r1w #(
      .WIDTH(NT_W),
      .DEPTH(REC_DEPTH)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (rec_we_i),
      .waddr_i(rec_waddr_i),
      .wdata_i(rec_i.nt),
      .re_i   (row0_in),
      .raddr_i(in_tag_i.rec[RecAW-1:0]),
      .rdata_o(nt_rd)
  );

  // Rows 0 .. NT_MAX-1 are converted; the rows above never reach z.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      if (in_valid_i && (in_tag_i.beat == REP_BEAT_W'(i))) begin
        z_q[i].re <= conv_z(in_row_i.re);
        z_q[i].im <= conv_z(in_row_i.im);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= in_valid_i && (in_tag_i.beat == REP_BEAT_LAST);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NT_MAX; i++) begin
      done_z_o[i] = (NT_W'(i) < nt_rd) ? z_q[i] : '0;
    end
  end

  assign done_o = done_q;

  // Only nt of the record is kept here; the entry index is narrower than the tag's record
  // field when REC_DEPTH < REC_DEPTH_MAX.
  logic unused_zout;
  assign unused_zout = ^{rec_i, in_tag_i.rec};

endmodule
