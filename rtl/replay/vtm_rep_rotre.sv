// vtm_rep_rotre: pipelined Re-pass rotation processor of the rotation replay (4D, Householder 3D
//   or 2D, chosen per beat).
// Function: one part beat per cycle on the real vector (x1 .. x4) of up to four rows: the
//   micro-rotations of the beat's mode with its direction bits, one per register stage
//   (vtm_qr_mrot; stage n: 4D micro-rotation n, or the Householder 3D / 2D micro-rotation
//   rep_re_step(n) where that is not -1, else pass-through), gain compensation of the mode's
//   m + 1 words by its constant (K4, K3, K2; lane 0 by unity for REP_RE_NONE, so it passes
//   unchanged), then, combinational from the compensation's register, saturation to W. The
//   words beyond the mode's m + 1 lanes are don't-care (they hold rows at and above nr, which
//   no pass and no z reads): lane k's compensation holds only the constants of the modes with
//   m >= k (lane 3 K4 alone), and its micro-rotations gate no term that only those modes use
//   (vtm_qr_mrot, LIVE). No vectoring, and only the current stage's direction bits travel with a
//   beat: stage 0's come with it (in_dir0_i), and each stage registers the next stage's three
//   bits from the direction store's entries of the two passes it serves (in_tab_i, stage
//   order), selected by the pass (in_sel_i) and entry (in_rec_i) that travel with the beat; an
//   entry does not change while a vector of its group is inside. in_tag_i travels beside.
// Latency: REP_ROTRE_LAT (24) cycles from the input to the result; one beat per cycle, no stall.
// Handshakes: none; in_valid_i qualifies the beat.
module vtm_rep_rotre
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter  int unsigned TAG_W     = 1,
    parameter  int unsigned REC_DEPTH = 8,
    localparam int unsigned RecAW     = $clog2(REC_DEPTH),
    localparam int unsigned Lanes     = 4,
    localparam int unsigned Stages    = REP_RE_STAGES
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Beat in
    input  logic                                        in_valid_i,
    input  vtm_rep_re_mode_e                            in_mode_i,
    input  logic             [      2:0]                in_dir0_i,
    input  logic                                        in_sel_i,
    input  logic             [RecAW-1:0]                in_rec_i,
    input  vtm_qr_w_t        [Lanes-1:0]                in_x_i,
    input  logic             [TAG_W-1:0]                in_tag_i,
    // Direction store entries of the two passes (pass, entry)
    input  vtm_rep_re_dir_t  [      1:0][REC_DEPTH-1:0] in_tab_i,
    // Result, combinational from the last register
    output logic                                        out_valid_o,
    output vtm_qr_w_t        [Lanes-1:0]                out_x_o,
    output logic             [TAG_W-1:0]                out_tag_o
);

  localparam int unsigned Pc = QR_CSD_K4_P;
  localparam int unsigned SelW = 2;
  // Compensation constants of lane k: those of the modes m >= k, indexed by m - k (lane 0:
  // unity, K2, K3, K4; lane 3: K4).
  localparam vtm_qr_csd_t [3:0] Consts = {QR_CSD_K4, QR_CSD_K3, QR_CSD_K2, REP_CSD_ONE};

  typedef vtm_qr_c_t csd_out_t;

  // Stage registers; index 0 is the input.
  logic             [Stages:0]            ms_valid;
  vtm_rep_re_mode_e [Stages:0]            ms_mode;
  logic             [Stages:0][      2:0] ms_dir;
  logic             [Stages:0]            ms_sel;
  logic             [Stages:0][RecAW-1:0] ms_rec;
  vtm_qr_c_t        [Stages:0][Lanes-1:0] ms_x;
  logic             [Stages:0][TAG_W-1:0] ms_tag;

  assign ms_valid[0] = in_valid_i;
  assign ms_mode[0]  = in_mode_i;
  assign ms_dir[0]   = in_dir0_i;
  assign ms_sel[0]   = in_sel_i;
  assign ms_rec[0]   = in_rec_i;
  assign ms_tag[0]   = in_tag_i;
  for (genvar k = 0; k < Lanes; k++) begin : gen_in
    assign ms_x[0][k] = vtm_qr_c_t'(in_x_i[k]);
  end

  for (genvar n = 0; n < Stages; n++) begin : gen_ms
    // Householder 3D and 2D take this stage where it holds the first use of its shift; 2D
    // has no micro-rotation of shift 16.
    localparam int Step = rep_re_step(n);
    localparam bit HasH3 = (Step >= 0);
    localparam bit Has2d = (Step >= 0) && (Step < int'(CORDIC_2D_ITER));

    vtm_qr_c_t [Lanes-1:0] nxt;
    logic      [      2:0] dir_next;

    // The next stage's bits (none after the last stage).
    if (n < int'(Stages) - 1) begin : gen_next
      assign dir_next = in_tab_i[ms_sel[n]][ms_rec[n]][n+1];
    end else begin : gen_last
      assign dir_next = '0;
    end

    logic [2:0] unused_dir;

    // Rotation only; every mode (none included) reaches every stage, and lane k matters only
    // in the modes of more than k components (LIVE).
    vtm_qr_mrot #(
        .LANES (Lanes),
        .SHIFT (QR_4D_SHIFT[n]),
        .CW    (QR_C),
        .HAS_2D(Has2d),
        .HAS_H3(HasH3),
        .HAS_4D(1'b1),
        .LIVE  (1'b1),
        .ADD_BK(1'b1)
    ) u_mr (
        .op_2d_i(ms_mode[n] == REP_RE_2D),
        .op_h3_i(ms_mode[n] == REP_RE_H3),
        .op_4d_i(ms_mode[n] == REP_RE_4D),
        .vec_i  (1'b0),
        .dir_i  (ms_dir[n]),
        .dir_o  (unused_dir),
        .x_i    (ms_x[n]),
        .x_o    (nxt)
    );

    logic unused_ms_dir;
    assign unused_ms_dir = ^unused_dir;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ms_valid[n+1] <= 1'b0;
      end else begin
        ms_valid[n+1] <= ms_valid[n];
      end
    end

    always_ff @(posedge clk_i) begin
      if (ms_valid[n]) begin
        ms_mode[n+1] <= ms_mode[n];
        ms_dir[n+1]  <= dir_next;
        ms_sel[n+1]  <= ms_sel[n];
        ms_rec[n+1]  <= ms_rec[n];
        ms_x[n+1]    <= nxt;
        ms_tag[n+1]  <= ms_tag[n];
      end
    end
  end

  // Gain compensation: lane k takes the mode's constant, of the modes m >= k (others: don't
  // care; lane 0 has them all).
  logic     [Lanes-1:0] c_valid;
  csd_out_t [Lanes-1:0] c_y;
  logic     [TAG_W-1:0] cd_tag_q;

  for (genvar k = 0; k < Lanes; k++) begin : gen_csd
    localparam int unsigned NSel = Lanes - k;
    localparam int unsigned LSelW = (NSel > 1) ? $clog2(NSel) : 1;
    localparam vtm_qr_csd_t [NSel-1:0] LaneConsts = Consts[Lanes-1-:NSel];
    localparam logic [SelW-1:0] LaneK = SelW'(unsigned'(k));
    logic [ SelW-1:0] m_rel;
    logic [LSelW-1:0] sel;
    assign m_rel = SelW'(ms_mode[Stages]) - LaneK;
    assign sel   = m_rel[LSelW-1:0];
    if (LSelW < SelW) begin : gen_unused_sel
      logic unused_sel;
      assign unused_sel = ^m_rel[SelW-1:LSelW];
    end
    vtm_qr_csd #(
        .IN_W  (QR_C),
        .NSEL  (NSel),
        .CONSTS(LaneConsts),
        .PC    (Pc),
        .SHIFT (Pc),
        .LAT   (1),
        .ACC_W (QR_C + Pc),
        .ADD_BK(1'b1)
    ) u_csd (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ms_valid[Stages]),
        .in_x_i     (ms_x[Stages][k]),
        .sel_i      (sel),
        .out_valid_o(c_valid[k]),
        .out_y_o    (c_y[k])
    );
  end

  always_ff @(posedge clk_i) begin
    if (ms_valid[Stages]) begin
      cd_tag_q <= ms_tag[Stages];
    end
  end

  // Result: saturation to W (the compensated words fit C; the wider csd bits are its sign
  // extension).
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      out_x_o[k] = qr_sat_w(vtm_qr_c_t'(c_y[k]));
    end
  end

  assign out_valid_o = c_valid[0];
  assign out_tag_o   = cd_tag_q;

  // Every lane's tree takes every beat, so c_valid[k] equals c_valid[0]; the
  // last stage selects no bits.
  logic unused_rotre;
  assign unused_rotre = ^{c_valid, ms_dir[Stages], ms_sel[Stages], ms_rec[Stages]};

endmodule
