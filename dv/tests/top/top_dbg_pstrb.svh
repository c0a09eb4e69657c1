// top_dbg_pstrb: APB PSTRB per byte (register chapter, general rules) on every writable register
// class, from the field lists of the register map:
// - RW: CTRL, AXI_ATTR, IRQ_ENABLE, a ring's BASE_LO, BASE_HI, SIZE and CTRL (WEIGHT, STEP_MODE),
//   a counter (RUN = 0), TRACE_FILTER, TRACE_RPTR, CAP_RING, CAP_TAG, CAP_VEC: a full write of
//   a random value, then a write of another value under a random strobe: the value read is the
//   strobed bytes of the second merged with the other bytes of the first, under the field mask;
//   PSTRB = 0 changes nothing.
// - Ring CTRL: ENABLE = 1 with PSTRB[0] = 0 leaves the ring IDLE (byte 0 only carries control).
// - W1C: IRQ_STATUS.CNT_OVF and a CNT_OVF flag (made by an overflow): a 1 in a byte whose strobe
//   is low clears nothing; with the strobe high it clears.
// - W1P: CNT_CTRL.CLEAR, TRACE_CTRL.CLEAR and CAP_CTRL.ARM with PSTRB[0] = 0: no pulse (the
//   counters keep counting, the trace keeps its count, the capture stays idle).
// A job at the end checks the block still works.
class top_dbg_pstrb extends top_dbg_base;
  function new(vtm_env env_i);
    super.new("top_dbg_pstrb", env_i);
    min_jobs = 1;
  endfunction

  virtual function void configure();
    cfg.watchdog_cycles = 2_000_000;
  endfunction

  function bit [31:0] merge(bit [31:0] a, bit [31:0] b, bit [3:0] strb);
    bit [31:0] m;
    for (int i = 0; i < 4; i++) m[8*i+:8] = strb[i] ? b[8*i+:8] : a[8*i+:8];
    return m;
  endfunction

  // One RW register: full write, strobed writes, PSTRB = 0.
  task rw_reg(bit [APB_AW-1:0] a, bit [31:0] mask, string name, bit [31:0] fixed_or = 0);
    bit [31:0] v0;
    bit [31:0] v1;
    bit [31:0] exp;
    bit [ 3:0] s;
    v0  = 32'(drng.next()) | fixed_or;
    exp = v0 & mask;
    env.regs.wr(a, v0);
    env.regs.rd_check(a, exp, {name, " after a full write"});
    for (int n = 0; n < 3; n++) begin
      v1  = 32'(drng.next()) | fixed_or;
      s   = 4'(drng.range(1, 14));
      exp = merge(exp, v1 & mask, s);
      env.regs.wr_strb(a, v1, s);
      env.regs.rd_check(a, exp, $sformatf("%s after a write of 0x%08h with PSTRB %04b", name, v1, s
                        ));
    end
    env.regs.wr_strb(a, ~exp, 4'b0000);
    env.regs.rd_check(a, exp, {name, " after a write with PSTRB 0"});
  endtask

  virtual task body();
    bit [31:0] v;
    bit [31:0] c0;
    vtm_job jobs[$];
    int unsigned rlast;
    rlast = cfg.num_rings - 1;
    rw_reg(REG_CTRL, 32'h1, "CTRL");
    env.regs.wr(REG_CTRL, 0);
    rw_reg(REG_AXI_ATTR, 32'h0000_7F7F, "AXI_ATTR");
    env.regs.wr(REG_AXI_ATTR, 32'h0000_0303);
    // No status bit is set here, so the enabled outputs stay low.
    env.irqmon.en = 4'hF;
    rw_reg(REG_IRQ_ENABLE, 32'h0000_000F, "IRQ_ENABLE");
    env.regs.set_irq_enable(4'b0000);
    rw_reg(env.regs.rreg(rlast, RR_BASE_LO), 32'hFFFF_FFC0, "ring BASE_LO");
    rw_reg(env.regs.rreg(rlast, RR_BASE_HI), 32'h0000_00FF, "ring BASE_HI");
    // SIZE: keep every merged value at 2 or above (bit 8 always set).
    rw_reg(env.regs.rreg(rlast, RR_SIZE), 32'h0000_FFFF, "ring SIZE", 32'h0000_0100);
    // Ring CTRL: WEIGHT in byte 1 by strobe; ENABLE in byte 0 without its strobe does nothing.
    env.regs.wr(env.regs.rreg(rlast, RR_CTRL), 32'h0000_0508);
    env.regs.rd_check(env.regs.rreg(rlast, RR_CTRL), 32'h0000_0508, "ring CTRL");
    env.regs.wr_strb(env.regs.rreg(rlast, RR_CTRL), 32'h0000_0A01, 4'b0010);
    env.regs.rd_check(env.regs.rreg(rlast, RR_CTRL), 32'h0000_0A08,
                      "ring CTRL after WEIGHT 10 and ENABLE 1 with PSTRB 0010");
    env.regs.rd_check(env.regs.rreg(rlast, RR_STATE), RING_IDLE,
                      "ring STATE after ENABLE 1 with PSTRB[0] 0");
    env.regs.wr_strb(env.regs.rreg(rlast, RR_CTRL), 32'h0000_0301, 4'b1110);
    env.regs.rd_check(env.regs.rreg(rlast, RR_STATE), RING_IDLE,
                      "ring STATE after ENABLE 1 with PSTRB 1110");
    env.regs.wr(env.regs.rreg(rlast, RR_CTRL), 32'h0000_0000);
    rw_reg(dbg.cnt_addr(CNT_RD_BEATS), 32'hFFFF_FFFF, "CNT 1");
    rw_reg(dbg.cnt_addr(dbg.lane_idx(cfg.num_lanes - 1, CNT_L_DP_USED)), 32'hFFFF_FFFF,
           "CNT DP_USED of the last lane");
    rw_reg(REG_TRACE_FILTER, 32'h00FF_FFFF, "TRACE_FILTER");
    env.regs.wr(REG_TRACE_FILTER, TRC_FILTER_RESET);
    rw_reg(REG_TRACE_RPTR, 32'(cfg.trace_depth - 1), "TRACE_RPTR");
    rw_reg(REG_CAP_RING, 32'h0000_0007, "CAP_RING");
    rw_reg(REG_CAP_TAG, 32'h0000_FFFF, "CAP_TAG");
    rw_reg(REG_CAP_VEC, 32'h000F_FFFF, "CAP_VEC");
    // W1C: an overflow of CYCLES sets CNT_OVF0 bit 0 and IRQ_STATUS.CNT_OVF.
    env.regs.wr(dbg.cnt_addr(CNT_CYCLES), 32'hFFFF_FF00);
    dbg.cnt_ctrl(1, 0);
    env.wait_cycles(400);
    env.regs.rd_check(REG_CNT_OVF0, 32'h1, "CNT_OVF0 after the CYCLES overflow");
    env.regs.wr_strb(REG_CNT_OVF0, 32'h0000_0001, 4'b1110);
    env.regs.rd_check(REG_CNT_OVF0, 32'h1, "CNT_OVF0 after W1C of bit 0 with PSTRB 1110");
    env.regs.wr_strb(REG_CNT_OVF0, 32'h0000_0001, 4'b0001);
    env.regs.rd_check(REG_CNT_OVF0, 32'h0, "CNT_OVF0 after W1C of bit 0 with PSTRB 0001");
    env.regs.rd(REG_IRQ_STATUS, v);
    vtm_tb_report::check(v[IRQ_CNT_OVF], "IRQ_STATUS.CNT_OVF not set by the overflow");
    env.regs.wr_strb(REG_IRQ_STATUS, 32'h1 << IRQ_CNT_OVF, 4'b1110);
    env.regs.rd(REG_IRQ_STATUS, v);
    vtm_tb_report::check(v[IRQ_CNT_OVF], "IRQ_STATUS.CNT_OVF cleared by a write with PSTRB 1110");
    env.regs.wr_strb(REG_IRQ_STATUS, 32'h1 << IRQ_CNT_OVF, 4'b0001);
    env.regs.rd(REG_IRQ_STATUS, v);
    vtm_tb_report::check(!v[IRQ_CNT_OVF],
                         "IRQ_STATUS.CNT_OVF not cleared by a write with PSTRB 0001");
    // W1P: CLEAR with PSTRB[0] = 0 (RUN kept at 1).
    env.regs.rd(dbg.cnt_addr(CNT_CYCLES), c0);
    env.regs.wr_strb(REG_CNT_CTRL, 32'h0000_0002, 4'b1110);
    env.regs.rd_check(REG_CNT_CTRL, 32'h1, "CNT_CTRL after RUN 0 CLEAR 1 with PSTRB 1110");
    env.regs.rd(dbg.cnt_addr(CNT_CYCLES), v);
    vtm_tb_report::check(
        v > c0, $sformatf(
        "CYCLES 0x%08h after 0x%08h: cleared or stopped by a write with PSTRB[0] 0", v, c0));
    env.regs.wr_strb(REG_CNT_CTRL, 32'h0000_0002, 4'b0001);
    env.regs.rd(dbg.cnt_addr(CNT_CYCLES), v);
    vtm_tb_report::check(v == 0, $sformatf("CYCLES 0x%08h after RUN 0 CLEAR 1 with PSTRB 0001", v));
    // Trace: record some events, then CLEAR without its strobe.
    env.regs.wr(REG_TRACE_CTRL, 32'h5);
    env.sb.dbg_irq_allow = 2'b01;
    new_ring(0, 4);
    jobs.delete();
    jobs.push_back(dbg_job(1, 1, MOD_QPSK, 1, 1, 2));
    env.seq.submit(0, jobs);
    finish_rings(RINGS_LIMIT'(1), 0);
    env.regs.rd(REG_TRACE_COUNT, c0);
    vtm_tb_report::check(c0 > 0, "TRACE_COUNT 0 after a traced job");
    env.regs.wr_strb(REG_TRACE_CTRL, 32'h0000_0004, 4'b1110);
    env.regs.rd_check(REG_TRACE_COUNT, c0, "TRACE_COUNT after CLEAR with PSTRB 1110");
    env.regs.rd_check(REG_TRACE_CTRL, 32'h1, "TRACE_CTRL after CLEAR with PSTRB 1110");
    env.regs.wr_strb(REG_TRACE_CTRL, 32'h0000_0004, 4'b0001);
    env.regs.rd_check(REG_TRACE_COUNT, 0, "TRACE_COUNT after CLEAR with PSTRB 0001");
    // Capture: ARM without its strobe.
    env.regs.wr_strb(REG_CAP_CTRL, 32'h0000_0001, 4'b1110);
    env.regs.rd_check(REG_CAP_STATUS, 0, "CAP_STATUS after ARM with PSTRB 1110");
    env.regs.wr_strb(REG_CAP_CTRL, 32'h0000_0001, 4'b0001);
    env.regs.rd(REG_CAP_STATUS, v);
    vtm_tb_report::check(v[CAP_STATUS_ARMED_BIT], "CAP_STATUS not ARMED after ARM with PSTRB 0001");
    env.regs.wr(REG_CAP_CTRL, 32'h2);
    dbg.cnt_ctrl(0, 1);
  endtask
endclass
