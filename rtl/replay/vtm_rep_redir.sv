// vtm_rep_redir: direction store slice of Re pass J of the rotation replay.
// Function: REC_DEPTH entries written in the cycle a record arrives: the mode (the pass's
//   m = nr-1-J for the record's size, REP_RE_NONE when the size has no RE J) and re[J]'s
//   direction bits in the stage order of the processor that runs the pass. TWO_D = 0: the
//   Re-pass processor vtm_rep_rotre (4D: dir[n] on stage n; Householder 3D and 2D:
//   dir[rep_re_step(n)] on stage n, the bits they do not have zero), held in flops (at most
//   REC_DEPTH_MAX x 71 bits) whose every entry is on tab_o: each stage of the processor selects
//   the next stage's bits by the entry its beat carries, so no direction bits travel with the
//   beats; the mode and the first stage's bits (dir_o, the rest 0) are read once per vector.
//   TWO_D = 1 (the pass of NR_MAX-1-J = 1 components, on a 2D rotation processor): dir[n][0]
//   for micro-rotation n in a vtm_ram_1r1w, read once per vector with the mode on dir_o (tab_o
//   unused, zero). The entry of a vector is read (pre_i) in the
//   cycle before the vector's real part beat enters the processor; the read data holds for
//   both part beats.
// Latency: one cycle from pre_i to mode_o (and dir_o); tab_o follows the writes one cycle
//   later. Handshakes: none.
module vtm_rep_redir
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter  int unsigned J         = 0,
    parameter  bit          TWO_D     = 1'b0,
    parameter  int unsigned REC_DEPTH = 8,
    localparam int unsigned RecAW     = $clog2(REC_DEPTH),
    localparam int unsigned DirW      = TWO_D ? CORDIC_2D_ITER : REP_RE_STAGES * QR_RE_DIRS
) (
    input  logic                             clk_i,
    // Record write
    input  logic                             rec_we_i,
    input  logic             [    RecAW-1:0] rec_waddr_i,
    input  vtm_dirrec_t                      rec_i,
    // Read of a vector's entry
    input  logic                             pre_i,
    input  logic             [    REC_W-1:0] pre_rec_i,
    output vtm_rep_re_mode_e                 mode_o,
    output logic             [     DirW-1:0] dir_o,
    // Every entry's direction bits in the Re-pass processor's stage order (TWO_D = 0)
    output vtm_rep_re_dir_t  [REC_DEPTH-1:0] tab_o
);

  localparam int unsigned MaxM = NR_MAX - 1 - J;
  // Direction bits per stage the pass can set: the 4D bits only for a pass of three components.
  localparam int unsigned StageDirs = (MaxM >= 3) ? QR_RE_DIRS : 2;
  localparam int unsigned StoreW = TWO_D ? CORDIC_2D_ITER : REP_RE_STAGES * StageDirs;

  if ((MaxM < 1) || (MaxM > 3) || (TWO_D != (MaxM == 1))) begin : gen_m_check
    $error("vtm_rep_redir: NR_MAX-1-J must be 1 .. 3, TWO_D exactly for 1");
  end

  typedef struct packed {
    vtm_rep_re_mode_e  mode;
    logic [StoreW-1:0] dir;
  } ent_t;

  ent_t                          wr_ent;
  ent_t                          rd_ent;
  int                            wr_m;
  vtm_rep_re_mode_e              wr_mode;
  logic             [StoreW-1:0] wr_dir;

  assign wr_ent.mode = wr_mode;
  assign wr_ent.dir  = wr_dir;

  // Mode of a record.
  always_comb begin
    wr_m = int'(rec_i.nr) - 1 - int'(J);
    wr_mode = REP_RE_NONE;
    if ((NT_W'(J) < rec_i.nt) && (wr_m >= 1)) begin
      wr_mode = vtm_rep_re_mode_e'(wr_m[1:0]);
    end
  end

  // Direction bits of a record in stage order, and the read data widened to the processor's
  // QR_RE_DIRS bits per stage (the third 0 without 4D).
  if (TWO_D) begin : gen_2d
    always_comb begin
      for (int unsigned n = 0; n < CORDIC_2D_ITER; n++) begin
        wr_dir[n] = rec_i.re[J].dir[n][0];
      end
    end
    assign dir_o = rd_ent.dir;
  end else begin : gen_re
    always_comb begin
      wr_dir = '0;
      for (int unsigned n = 0; n < REP_RE_STAGES; n++) begin
        if (wr_mode == REP_RE_4D) begin
          for (int unsigned b = 0; b < StageDirs; b++) begin
            wr_dir[StageDirs*n+b] = rec_i.re[J].dir[n][b];
          end
        end else if (rep_re_step(n) >= 0) begin
          for (int unsigned b = 0; b < 2; b++) begin
            wr_dir[StageDirs*n+b] = rec_i.re[J].dir[rep_re_step(n)][b];
          end
        end
      end
    end
    always_comb begin
      dir_o = '0;
      for (int unsigned n = 0; n < REP_RE_STAGES; n++) begin
        for (int unsigned b = 0; b < StageDirs; b++) begin
          dir_o[QR_RE_DIRS*n+b] = rd_ent.dir[StageDirs*n+b];
        end
      end
    end
  end

  if (TWO_D) begin : gen_ram
    vtm_ram_1r1w #(
        .WIDTH(unsigned'($bits(ent_t))),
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
    assign tab_o = '0;
  end else begin : gen_flops
    // The entries (datapath flops, written with a record) and the registered read of the mode.
    ent_t [REC_DEPTH-1:0] ent_q;

    always_ff @(posedge clk_i) begin
      for (int unsigned e = 0; e < REC_DEPTH; e++) begin
        if (rec_we_i && (rec_waddr_i == RecAW'(e))) begin
          ent_q[e] <= wr_ent;
        end
      end
    end

    // Registered read: the mode and the first stage's bits (dir_o, the other stages' bits 0).
    logic [StageDirs-1:0] rd_dir0_q;

    always_ff @(posedge clk_i) begin
      if (pre_i) begin
        rd_ent.mode <= ent_q[pre_rec_i[RecAW-1:0]].mode;
        rd_dir0_q   <= ent_q[pre_rec_i[RecAW-1:0]].dir[StageDirs-1:0];
      end
    end
    assign rd_ent.dir = StoreW'(rd_dir0_q);

    always_comb begin
      tab_o = '0;
      for (int unsigned e = 0; e < REC_DEPTH; e++) begin
        for (int unsigned n = 0; n < REP_RE_STAGES; n++) begin
          for (int unsigned b = 0; b < StageDirs; b++) begin
            tab_o[e][n][b] = ent_q[e].dir[StageDirs*n+b];
          end
        end
      end
    end
  end

  assign mode_o = rd_ent.mode;

  // The slice keeps only its own fields of the record; the entry index is narrower than the
  // tag's record field when REC_DEPTH < REC_DEPTH_MAX.
  logic unused_redir;
  assign unused_redir = ^{rec_i, pre_rec_i, wr_m};

endmodule
