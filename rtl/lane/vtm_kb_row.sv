// vtm_kb_row: row setup of one tree level, once per vector.
// Function: from a vector's R, z and sizes, the coefficients of complex row ROW that the level
//   (its imaginary row when IS_IM, else its real row) reads: Re and Im of r[ROW][j] for
//   ROW < j < NT (other columns 0), the matching part of z[ROW], the multiples j * d for
//   j = 0 .. 15 of the clamped diagonal d = max(Re r[ROW][ROW], 0) by shift-add (at most two
//   adds in series), and log2(M) - 1 of the constellation.
// Latency: combinational; the user registers the result.
// Handshakes: none.
// R arrives whole: the row reads only the entries of its own level and leaves the rest.
// verilator lint_off UNUSEDSIGNAL
module vtm_kb_row
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned ROW   = 0,
    parameter bit          IS_IM = 1'b1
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

  logic [DMUL_W-1:0] d;
  logic [DMUL_W-1:0] d2;
  logic [DMUL_W-1:0] d3;
  logic [DMUL_W-1:0] d4;
  logic [DMUL_W-1:0] d8;
  logic [DMUL_W-1:0] d12;
  logic [DMUL_W-1:0] d16;

  // Clamped diagonal: a negative diagonal counts as 0.
  assign d   = r_i[ROW][ROW].re[RZ_W-1] ? '0 : DMUL_W'(r_i[ROW][ROW].re[RZ_W-2:0]);

  assign d2  = d << 1;
  assign d4  = d << 2;
  assign d8  = d << 3;
  assign d16 = d << 4;
  assign d3  = d2 + d;
  assign d12 = d8 + d4;

  // j * d with at most two adds in series; 15 * 32767 < 2^19 never overflows DMUL_W.
  always_comb begin
    row_o.dmul[0]  = '0;
    row_o.dmul[1]  = d;
    row_o.dmul[2]  = d2;
    row_o.dmul[3]  = d3;
    row_o.dmul[4]  = d4;
    row_o.dmul[5]  = d4 + d;
    row_o.dmul[6]  = d4 + d2;
    row_o.dmul[7]  = d8 - d;
    row_o.dmul[8]  = d8;
    row_o.dmul[9]  = d8 + d;
    row_o.dmul[10] = d8 + d2;
    row_o.dmul[11] = d8 + d3;
    row_o.dmul[12] = d12;
    row_o.dmul[13] = d12 + d;
    row_o.dmul[14] = d16 - d2;
    row_o.dmul[15] = d16 - d;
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
