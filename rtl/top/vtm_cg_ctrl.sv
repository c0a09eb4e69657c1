// vtm_cg_ctrl: coarse clock gate of one unit (a QR engine with its rotation replay, or a lane).
// Function: counts the items the unit holds (enter_i adds one, each bit of leave_i takes one)
//   and gates the unit's clock through vtm_clk_gate. The clock runs while the unit holds an
//   item or has work announced (hold_i, enter_i), for HANG further cycles after that (the
//   hang-over, so that the unit's internal state after its last handshake settles and short
//   gaps do not toggle the gate), in every cycle of wake_i (work that reaches the unit in that
//   same cycle), while cg_dis_i is 1 and while test_mode_i is 1.
// Timing: the enable is an OR of flops (the hang-over count, the registered CTRL.CG_DIS and the
//   sender's wake flop), so it settles early in the cycle and meets the gate's latch, which
//   takes it in the clock's low phase; the edge at the end of a cycle with the enable on clocks
//   the unit. Nothing combinational from the unit's own outputs reaches the enable.
// Latency: hold_i or enter_i in cycle t keeps the clock on from t + 1 to t + HANG at least;
//   wake_i in cycle t clocks the edge at the end of t.
// Handshakes: enter_i and leave_i are take pulses of the unit's handshakes; gated_o is 1 in a
//   cycle whose closing rising edge the gate suppresses (debug counter, bound checker).
// Reset: the count resets to 0 and the hang-over to HANG (the clock runs through reset and for
//   HANG cycles after it).
module vtm_cg_ctrl #(
    parameter int unsigned OCC_W = 6,
    parameter int unsigned HANG  = 8
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // Clock of the unit
    output logic       clk_o,
    // DFT: 1 forces the clock on
    input  logic       test_mode_i,
    // Register bit CTRL.CG_DIS, registered: 1 keeps the clock on
    input  logic       cg_dis_i,
    // Items entering and leaving the unit (take pulses), work announced (level), and work that
    // reaches the unit in this cycle (a flop of the sender)
    input  logic       enter_i,
    input  logic [1:0] leave_i,
    input  logic       hold_i,
    input  logic       wake_i,
    // The gate suppresses the rising edge at the end of this cycle
    output logic       gated_o
);

  localparam int unsigned HangW = $clog2(HANG + 1);
  localparam logic [HangW-1:0] HangFull = HangW'(HANG);
  localparam logic [HangW-1:0] HangOne = 1;

  if (OCC_W < 1 || OCC_W > 16) begin : gen_occ_check
    $error("vtm_cg_ctrl: OCC_W must be 1..16");
  end
  if (HANG < 2) begin : gen_hang_check
    $error("vtm_cg_ctrl: HANG must be at least 2");
  end

  logic [OCC_W-1:0] occ_q;
  logic [OCC_W-1:0] occ_d;
  logic [HangW-1:0] hang_q;
  logic [HangW-1:0] hang_d;
  logic             work;
  logic             en;

  // Items held: both leave bits can be set in one cycle (a QR engine tile and a replay tile).
  assign occ_d = occ_q + OCC_W'(enter_i) - OCC_W'(leave_i[0]) - OCC_W'(leave_i[1]);
  assign work  = hold_i | enter_i | (occ_q != '0);

  always_comb begin
    hang_d = hang_q;
    if (work) begin
      hang_d = HangFull;
    end else if (hang_q != '0) begin
      hang_d = hang_q - HangOne;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q  <= '0;
      hang_q <= HangFull;
    end else begin
      occ_q  <= occ_d;
      hang_q <= hang_d;
    end
  end

  assign en      = wake_i | (hang_q != '0) | cg_dis_i;
  assign gated_o = ~en & ~test_mode_i;

  vtm_clk_gate u_clk_gate (
      .clk_i    (clk_i),
      .clk_o    (clk_o),
      .en_i     (en),
      .test_en_i(test_mode_i)
  );

endmodule
