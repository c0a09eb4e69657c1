// vtm_kb_row: row setup of one tree level, once per vector.
// Function: from a vector's R, z and sizes, the coefficients of complex row ROW that the level
//   (its imaginary row when IS_IM, else its real row) reads: Re and Im of r[ROW][j] for
//   ROW < j < NT (other columns 0), the matching part of z[ROW], the multiples j * d for
//   j = 0 .. 15 of the clamped diagonal d = max(Re r[ROW][ROW], 0) by shift-add (kb_dmul, at
//   most two adds in series; DMUL_ALL = 0: d alone, as dmul[1]), and log2(M) - 1 of the
//   constellation.
// Latency: combinational; the user registers the result.
// Handshakes: none.
// R arrives whole: the row reads only the entries of its own level and leaves the rest.
// verilator lint_off UNUSEDSIGNAL
module vtm_kb_row
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned ROW      = 0,
    parameter bit          IS_IM    = 1'b1,
    parameter bit          DMUL_ALL = 1'b1
) (
    // Vector: R, z and the job's sizes
    input  vtm_rmat_t              r_i,
    input  vtm_zvec_t              z_i,
    input  logic        [NT_W-1:0] nt_i,
    input  vtm_mod_e               modu_i,
    // Row constants
    output vtm_kb_row_t            row_o
);
  // verilator lint_on UNUSEDSIGNAL

  if (ROW >= NT_MAX) begin : gen_row_check
    $error("vtm_kb_row: ROW must be below NT_MAX");
  end

  logic [KB_D_W-1:0] d;

  // Clamped diagonal: a negative diagonal counts as 0.
  assign d = r_i[ROW][ROW].re[RZ_W-1] ? '0 : r_i[ROW][ROW].re[RZ_W-2:0];

  // j * d (kb_dmul); with DMUL_ALL = 0 only dmul[1] = d, for a user that makes the multiples
  // itself.
  always_comb begin
    if (DMUL_ALL) begin
      row_o.dmul = kb_dmul(d);
    end else begin
      row_o.dmul    = '0;
      row_o.dmul[1] = DMUL_W'(d);
    end
  end

  // Coefficients of the later layers; the diagonal block has no cross term (real diagonal).
  always_comb begin
    for (int unsigned j = 0; j < NT_MAX; j++) begin
      if ((j > ROW) && (j < 32'(nt_i))) begin
        row_o.cx[j] = r_i[ROW][j].re;
        row_o.cy[j] = r_i[ROW][j].im;
      end else begin
        row_o.cx[j] = '0;
        row_o.cy[j] = '0;
      end
    end
  end

  assign row_o.zp   = IS_IM ? z_i[ROW].im : z_i[ROW].re;
  assign row_o.mlog = modu_i;

endmodule
