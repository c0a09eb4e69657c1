// tb_cg_ctrl: self-checking test of the coarse clock-gate controller vtm_cg_ctrl (integration
// chapter, "Clock gating"), two instances (HANG 8 with a 6-bit count, HANG 3 with a 4-bit
// count) under the same random stimulus: busy bursts (1 to 40 cycles) and idle gaps (1 to
// 60), items entering and leaving (one or two in a cycle), work announced, wake pulses,
// CTRL.CG_DIS and test mode toggled now and then, a reset in the middle.
// Expected value, from the rule of the integration chapter and not from the design's countdown:
// the rising edge that closes cycle t reaches the unit when test mode or CG_DIS is 1 in t, when
// wake is 1 in t, or when the unit held or was offered work (an item inside, hold, or enter) in
// one of the HANG cycles before t; after reset the clock runs for HANG cycles. Checked in every
// cycle: gated_o is the complement of that, and the gated clock has (or has not) a rising edge
// at the end of the cycle accordingly. Prints TEST PASSED or TEST FAILED.
module tb_cg_ctrl;
  localparam int unsigned NumInst = 2;
  localparam int unsigned Cycles = 200_000;

  logic clk;
  logic rst_n;
  logic test_mode;
  logic cg_dis;
  logic enter;
  logic [1:0] leave;
  logic hold;
  logic wake;
  logic [NumInst-1:0] clk_g;
  logic [NumInst-1:0] gated;
  logic [NumInst-1:0] edge_seen;
  int unsigned errors;
  int unsigned n_gated[NumInst];
  int unsigned n_on[NumInst];
  int occ;  // items inside, the testbench's count

  vtm_cg_ctrl #(
      .OCC_W(6),
      .HANG (8)
  ) u_cg8 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clk_o      (clk_g[0]),
      .test_mode_i(test_mode),
      .cg_dis_i   (cg_dis),
      .enter_i    (enter),
      .leave_i    (leave),
      .hold_i     (hold),
      .wake_i     (wake),
      .gated_o    (gated[0])
  );

  vtm_cg_ctrl #(
      .OCC_W(4),
      .HANG (3)
  ) u_cg3 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clk_o      (clk_g[1]),
      .test_mode_i(test_mode),
      .cg_dis_i   (cg_dis),
      .enter_i    (enter),
      .leave_i    (leave),
      .hold_i     (hold),
      .wake_i     (wake),
      .gated_o    (gated[1])
  );

  function automatic int unsigned hang_of(int i);
    return (i == 0) ? 8 : 3;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Rising edges of the gated clocks, cleared at each rising edge of clk (sampled before).
  for (genvar i = 0; i < NumInst; i++) begin : gen_edge
    always @(posedge clk_g[i]) edge_seen[i] = 1'b1;
  end

  initial begin
    int unsigned seed;
    int unsigned idle_left;
    int unsigned busy_left;
    longint last_work;  // last cycle with work (relative to the cycle count below)
    longint t;
    bit exp_pass;
    bit work;
    logic [NumInst-1:0] gated_t;
    int unsigned nlv;
    errors = 0;
    occ = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (n_gated[i]) begin
      n_gated[i] = 0;
      n_on[i] = 0;
    end
    {test_mode, cg_dis, enter, leave, hold, wake} = '0;
    edge_seen = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    edge_seen = '0;
    last_work = -1;
    t = 0;
    idle_left = 0;
    busy_left = 0;
    for (int unsigned c = 0; c < Cycles; c++) begin
      // Inputs of cycle t, one time unit after the rising edge (as flops of the senders).
      if (busy_left == 0 && idle_left == 0) begin
        if ($urandom_range(0, 1)) busy_left = $urandom_range(1, 40);
        else idle_left = $urandom_range(1, 60);
      end
      enter = 1'b0;
      leave = 2'b00;
      hold  = 1'b0;
      wake  = 1'b0;
      if (busy_left > 0) begin
        busy_left--;
        enter = ($urandom_range(0, 3) == 0) && occ < 12;
        nlv   = (occ >= 2) ? $urandom_range(0, 2) : (occ == 1) ? $urandom_range(0, 1) : 0;
        if ($urandom_range(0, 2) != 0) nlv = 0;
        leave = (nlv == 2) ? 2'b11 : (nlv == 1) ? ($urandom_range(0, 1) ? 2'b01 : 2'b10) : 2'b00;
        hold  = ($urandom_range(0, 4) == 0);
        wake  = enter && $urandom_range(0, 1);
      end else begin
        idle_left--;
        // Leave pulses may drain the items in the idle phase.
        if (occ > 0 && $urandom_range(0, 3) == 0) leave = 2'b01;
        // A wake without enter: work that reaches the unit in this cycle only.
        wake = ($urandom_range(0, 15) == 0);
      end
      if ($urandom_range(0, 2999) == 0) cg_dis = ~cg_dis;
      if ($urandom_range(0, 4999) == 0) test_mode = ~test_mode;
      // Reset in the middle, with items inside (the count restarts from 0); the cycle after
      // it is the first of the new run.
      if (c == Cycles / 2) begin
        rst_n = 1'b0;
        occ   = 0;
        enter = 1'b0;
        leave = 2'b00;
        hold  = 1'b0;
        wake  = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        last_work = t - 1;
        edge_seen = '0;
      end
      // During the cycle (before the falling edge at which the gates take the enable): the
      // gated flags of cycle t.
      #3;
      gated_t = gated;
      work = hold || enter || (occ > 0);
      // The rising edge that closes cycle t, and one time unit later its effect.
      @(posedge clk);
      #1;
      for (int i = 0; i < NumInst; i++) begin
        exp_pass = test_mode || cg_dis || wake || (t - last_work <= longint'(hang_of(i)));
        if (gated_t[i] !== !exp_pass) begin
          if (errors < 20)
            $display(
                "ERROR cycle %0d: instance HANG %0d gated_o %b, expected %b",
                t,
                hang_of(
                    i
                ),
                gated_t[i],
                !exp_pass
            );
          errors++;
        end
        if (edge_seen[i] !== exp_pass) begin
          if (errors < 20)
            $display(
                "ERROR cycle %0d: instance HANG %0d gated clock edge %b, expected %b",
                t,
                hang_of(
                    i
                ),
                edge_seen[i],
                exp_pass
            );
          errors++;
        end
        if (exp_pass) n_on[i]++;
        else n_gated[i]++;
      end
      edge_seen = '0;
      occ = occ + int'(enter) - int'(leave[0]) - int'(leave[1]);
      if (work) last_work = t;
      t++;
    end
    for (int i = 0; i < NumInst; i++) begin
      $display("tb_cg_ctrl: HANG %0d: %0d cycles clocked, %0d gated", hang_of(i), n_on[i],
               n_gated[i]);
      if (n_gated[i] == 0 || n_on[i] == 0) begin
        $display("ERROR: HANG %0d: no gated or no clocked cycle (stimulus too weak)", hang_of(i));
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    if (errors != 0) $fatal(1, "tb_cg_ctrl failed");
    $finish;
  end
endmodule
