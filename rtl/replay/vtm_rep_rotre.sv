// vtm_rep_rotre: pipelined Re-pass rotation processor of the rotation replay, for the passes of
//   up to MAXM annihilated components (MAXM = 3: 4D, Householder 3D or 2D; MAXM = 2:
//   Householder 3D or 2D).
// Function: one part beat per cycle on the real vector (x1 .. x(MAXM+1)) of rows j ..
//   j + MAXM: the micro-rotations of the beat's mode with its direction bits (vtm_rep_msre, one
//   per register stage), gain compensation of every word by the mode's constant (K4, K3, K2;
//   the unity constant for the words beyond the mode's m + 1 rows and for REP_RE_NONE, which
//   so pass unchanged), saturation to W, registered. No vectoring. in_tag_i travels beside.
// Latency: rep_rotre_lat(MAXM) cycles (26 for MAXM = 3, 20 for MAXM = 2) from the input to the
//   output registers; one beat per cycle, no stall.
// Handshakes: none; in_valid_i qualifies the beat.
module vtm_rep_rotre
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter  int unsigned MAXM   = 3,
    parameter  int unsigned TAG_W  = 1,
    localparam int unsigned Lanes  = MAXM + 1,
    localparam int unsigned Stages = rep_re_stages(MAXM)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Beat in
    input  logic                                    in_valid_i,
    input  vtm_rep_re_mode_e                        in_mode_i,
    input  logic             [Stages-1:0][MAXM-1:0] in_dir_i,
    input  vtm_qr_w_t        [ Lanes-1:0]           in_x_i,
    input  logic             [ TAG_W-1:0]           in_tag_i,
    // Beat out, registered
    output logic                                    out_valid_o,
    output vtm_qr_w_t        [ Lanes-1:0]           out_x_o,
    output logic             [ TAG_W-1:0]           out_tag_o
);

  localparam int unsigned Pc = (MAXM >= 3) ? QR_CSD_K4_P : QR_CSD_K3_P;
  localparam int unsigned CsdOutW = QR_ACC_W - Pc;
  localparam int unsigned SelW = $clog2(MAXM + 1);
  // Compensation constants indexed by the mode value (= m): unity, K2, K3, K4.
  localparam vtm_qr_csd_t [3:0] AllConsts = {QR_CSD_K4, QR_CSD_K3, QR_CSD_K2, REP_CSD_ONE};
  localparam vtm_qr_csd_t [MAXM:0] Consts = AllConsts[MAXM:0];

  if ((MAXM < 2) || (MAXM > 3)) begin : gen_maxm_check
    $error("vtm_rep_rotre: MAXM must be 2 or 3 (MAXM = 1 uses vtm_rep_rot2d)");
  end

  typedef logic signed [CsdOutW-1:0] csd_out_t;

  // Micro-rotation stages; index 0 is the input.
  logic             [Stages:0]                       ms_valid;
  vtm_rep_re_mode_e [Stages:0]                       ms_mode;
  logic             [Stages:0][Stages-1:0][MAXM-1:0] ms_dir;
  vtm_qr_c_t        [Stages:0][ Lanes-1:0]           ms_x;
  logic             [Stages:0][ TAG_W-1:0]           ms_tag;

  assign ms_valid[0] = in_valid_i;
  assign ms_mode[0]  = in_mode_i;
  assign ms_dir[0]   = in_dir_i;
  assign ms_tag[0]   = in_tag_i;
  for (genvar k = 0; k < Lanes; k++) begin : gen_in
    assign ms_x[0][k] = vtm_qr_c_t'(in_x_i[k]);
  end

  for (genvar n = 0; n < Stages; n++) begin : gen_ms
    vtm_rep_msre #(
        .MAXM (MAXM),
        .N    (n),
        .TAG_W(TAG_W)
    ) u_ms (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ms_valid[n]),
        .in_mode_i  (ms_mode[n]),
        .in_dir_i   (ms_dir[n]),
        .in_x_i     (ms_x[n]),
        .in_tag_i   (ms_tag[n]),
        .out_valid_o(ms_valid[n+1]),
        .out_mode_o (ms_mode[n+1]),
        .out_dir_o  (ms_dir[n+1]),
        .out_x_o    (ms_x[n+1]),
        .out_tag_o  (ms_tag[n+1])
    );
  end

  // Gain compensation: lane k takes the mode's constant when k <= m, else unity.
  logic     [Lanes-1:0]            c_valid;
  csd_out_t [Lanes-1:0]            c_y;
  logic     [      1:0]            cd_valid_q;
  logic     [      1:0][TAG_W-1:0] cd_tag_q;

  for (genvar k = 0; k < Lanes; k++) begin : gen_csd
    logic [SelW-1:0] sel;
    if (k == 0) begin : gen_first
      assign sel = SelW'(ms_mode[Stages]);
    end else begin : gen_other
      assign sel = (k <= int'(ms_mode[Stages])) ? SelW'(ms_mode[Stages]) : '0;
    end
    vtm_qr_csd #(
        .IN_W  (QR_C),
        .NSEL  (MAXM + 1),
        .CONSTS(Consts),
        .PC    (Pc),
        .SHIFT (Pc)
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cd_valid_q <= '0;
    end else begin
      cd_valid_q <= {cd_valid_q[0], ms_valid[Stages]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (ms_valid[Stages]) begin
      cd_tag_q[0] <= ms_tag[Stages];
    end
    if (cd_valid_q[0]) begin
      cd_tag_q[1] <= cd_tag_q[0];
    end
  end

  // Output stage: saturation to W (the compensated words fit C; the wider csd bits are its sign
  // extension).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= c_valid[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid[0]) begin
      for (int unsigned k = 0; k < Lanes; k++) begin
        out_x_o[k] <= qr_sat_w(vtm_qr_c_t'(c_y[k]));
      end
      out_tag_o <= cd_tag_q[1];
    end
  end

  // Every lane's tree takes every beat, so c_valid[k] equals c_valid[0] and cd_valid_q[1]; the
  // last stage's direction bits are all consumed.
  logic unused_rotre;
  assign unused_rotre = ^{c_valid, cd_valid_q[1], ms_dir[Stages], c_y};

endmodule
