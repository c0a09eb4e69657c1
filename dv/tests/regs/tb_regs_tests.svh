// tb_regs_tests: the tests of tb_regs (included in the module: they drive its APB requester and
// core-side knobs). Every transfer is checked against regs_model by the monitors of tb_regs;
// the tests below choose the stimulus, check the reset values against the values typed in from
// the register map, and require that the traffic exercised what they are about.
//   regs_map     every offset below 0x400: reset values, read-back per access type, PSTRB byte
//                lanes, PSTRB = 0, unaligned and unmapped offsets, writes of read-only
//                registers, refused writes in each ring state, W1C events and clears (also in
//                one cycle), ring control pulses, interrupt outputs, the debug window.
//   regs_random  random transfers, random ring states and events, in four phases of rates.
//   regs_reset   random traffic with resets: both domains together, the core domain alone, the
//                APB domain alone (each followed by both, as the integration guide requires
//                before the crossing is used again), at random points of transfers.

localparam logic [11:0] A_ID = 12'h000;
localparam logic [11:0] A_VERSION = 12'h004;
localparam logic [11:0] A_CONFIG = 12'h008;
localparam logic [11:0] A_CONFIG2 = 12'h00C;
localparam logic [11:0] A_CTRL = 12'h010;
localparam logic [11:0] A_ATTR = 12'h014;
localparam logic [11:0] A_IRQ_STATUS = 12'h020;
localparam logic [11:0] A_IRQ_ENABLE = 12'h024;
localparam logic [11:0] A_RING_DONE = 12'h028;
localparam logic [11:0] A_RING_ERR = 12'h02C;
localparam logic [5:0] R_BASE_LO = 6'h00;
localparam logic [5:0] R_BASE_HI = 6'h04;
localparam logic [5:0] R_SIZE = 6'h08;
localparam logic [5:0] R_PROD = 6'h0C;
localparam logic [5:0] R_CONS = 6'h10;
localparam logic [5:0] R_CTRL = 6'h14;
localparam logic [5:0] R_STATE = 6'h18;
localparam logic [5:0] R_ERR_CODE = 6'h1C;
localparam logic [5:0] R_ERR_ADDR_LO = 6'h20;
localparam logic [5:0] R_ERR_ADDR_HI = 6'h24;
localparam logic [5:0] R_DONE_COUNT = 6'h28;

function automatic logic [11:0] ring_addr(int r, logic [5:0] off);
  return 12'(12'h100 + 12'h40 * r + off);
endfunction

// Mapped offsets below 0x400 in this configuration (register map, "Map").
function automatic bit is_mapped(logic [11:0] a);
  if (a[1:0] != 2'b00) return 1'b0;
  if (a < 12'h030) return a != 12'h018 && a != 12'h01C;
  if (a < 12'h100 || a >= 12'h300) return 1'b0;
  return ((a - 12'h100) >> 6) < NUM_RINGS && a[5:0] <= 6'h34;
endfunction

// CONFIG and CONFIG2 of the two shipped configurations, typed in from the register map.
function automatic bit doc_config(output logic [31:0] c, output logic [31:0] c2);
  if (NUM_QR == 2 && NUM_LANES == 4 && K_MAX == 16 && MOD_MAX == MOD_QAM256 && NUM_RINGS == 8 &&
        AXI_DW == 128 && TRACE_DEPTH == 2048 && REORDER_DEPTH == 128) begin
    c  = 32'h0B48_7042;  // macro cell
    c2 = 32'h0000_0080;
    return 1'b1;
  end
  if (NUM_QR == 1 && NUM_LANES == 1 && K_MAX == 4 && MOD_MAX == MOD_QAM64 && NUM_RINGS == 2 &&
        AXI_DW == 64 && TRACE_DEPTH == 64 && REORDER_DEPTH == 16) begin
    c  = 32'h0632_4411;  // test chip
    c2 = 32'h0000_0010;
    return 1'b1;
  end
  return 1'b0;
endfunction

// Reset values of every register below 0x400 (ring state inputs at their reset values too).
task automatic check_reset_values();
  logic [31:0] c;
  logic [31:0] c2;
  if (!doc_config(c, c2)) begin
    fail("parameters are not a shipped configuration: no CONFIG value to compare");
    return;
  end
  rd_chk(A_ID, 32'h5654_4D31);
  rd_chk(A_VERSION, 32'h0001_0000);
  rd_chk(A_CONFIG, c);
  rd_chk(A_CONFIG2, c2);
  rd_chk(A_CTRL, 32'h0);
  rd_chk(A_ATTR, 32'h0000_0303);
  rd_chk(A_IRQ_STATUS, 32'h0);
  rd_chk(A_IRQ_ENABLE, 32'h0);
  rd_chk(A_RING_DONE, 32'h0);
  rd_chk(A_RING_ERR, 32'h0);
  for (int r = 0; r < NUM_RINGS; r++) begin
    for (int off = 0; off <= 'h2C; off += 4) rd_chk(ring_addr(r, 6'(off)), 32'h0);
    rd_chk(ring_addr(r, 6'h30), 32'h0000_0040);  // BW_BURST
    rd_chk(ring_addr(r, 6'h34), 32'h0);  // BW_LEVEL: the job manager's level (0 here)
  end
endtask

// Waits a number of core cycles.
task automatic core_wait(int unsigned n);
  repeat (n) @(negedge clk);
endtask

// One event pulse of the given kinds (bit 0 job done, 1 job error of ring r, 2 counter
// overflow, 3 trace full) in the next core cycle.
task automatic pulse_evt(logic [3:0] kinds, int unsigned r);
  @(negedge clk);
  #(3ps);
  evt_force_kind = kinds;
  evt_force_ring = r;
  evt_force = 1'b1;
  core_wait(2);
endtask

task automatic set_state(int unsigned r, vtm_ring_state_e s);
  stat_set[r].state = s;
  core_wait(2);
endtask

// An RW register at addr: patterns, each byte lane alone, random strobes, PSTRB = 0.
task automatic rw_lanes(logic [11:0] addr);
  logic [31:0] d;
  logic [31:0] pat[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
  foreach (pat[i]) begin
    wr(addr, pat[i]);
    rd(addr, d);
  end
  wr(addr, 32'hFFFF_FFFF);
  for (int b = 0; b < 4; b++) begin
    wr(addr, 32'h0, 4'(1 << b));
    rd(addr, d);
  end
  for (int b = 0; b < 4; b++) begin
    wr(addr, 32'hFFFF_FFFF, 4'(1 << b));
    rd(addr, d);
  end
  repeat (6) begin
    wr(addr, rnd(), 4'(rnd()));
    rd(addr, d);
  end
  wr(addr, rnd(), 4'h0);
  rd(addr, d);
endtask

task automatic ring_ctrl_writes(int r, bit size_ok);
  logic [31:0] d;
  logic [11:0] a;
  a = ring_addr(r, R_CTRL);
  // ENABLE = 1: refused while SIZE is below 2, also with byte 0 alone.
  wr(a, 32'h0000_0F09);
  wr(a, 32'h0000_0001, 4'b0001);
  // ENABLE in the data but byte 0 not strobed: only WEIGHT changes, no pulse.
  wr(a, 32'h0000_0517, 4'b0010);
  rd(a, d);
  // ENABLE = 0 with DRAIN, ABORT, STEP, STEP_MODE: pulses, W1P bits read 0.
  wr(a, 32'h0000_0216);
  rd(a, d);
  wr(a, 32'h0000_0308);
  rd(a, d);
  wr(a, 32'hFFFF_FFFE, 4'b1101);
  rd(a, d);
  wr(a, 32'hFFFF_FFFE, 4'b0000);
  if (size_ok) begin
    wr(a, 32'h0000_0001);
    rd(a, d);
    wr(a, 32'h0000_0A1F);
    rd(a, d);
    wr(a, 32'h0000_0000, 4'b0010);
    rd(a, d);
    wr(a, 32'h0000_0002, 4'b0001);
    wr(a, 32'h0000_0004, 4'b0001);
    wr(a, 32'h0000_0010, 4'b0001);
    wr(a, 32'h0000_0010, 4'b1110);
    repeat (6) begin
      wr(a, rnd(), 4'(rnd()));
      rd(a, d);
    end
  end
endtask

task automatic test_map();
  logic [31:0] d;
  logic [11:0] a;
  bit e;
  logic [11:0] ro[$];
  check_reset_values();
  // Every word offset below 0x400 (reads), then unaligned reads and writes of mapped ones.
  for (int off = 0; off < 'h400; off += 4) rd(12'(off), d);
  for (int off = 0; off < 'h400; off += 4) begin
    if (is_mapped(12'(off)) || off >= 'h100 && off < 'h300 && (off & 'h3F) <= 'h34) begin
      rd(12'(off + 1 + rnd() % 3), d);
      wr(12'(off + 1 + rnd() % 3), 32'hFFFF_FFFF);
    end
  end
  // Writes of every unmapped word offset below 0x400 (no effect; PSLVERR).
  for (int off = 0; off < 'h400; off += 4) begin
    if (!is_mapped(12'(off))) wr(12'(off), 32'hFFFF_FFFF);
  end
  for (int off = 0; off < 'h30; off += 4) rd(12'(off), d);
  // Read-only registers: writes refused with any strobes, values unchanged.
  ro = '{A_ID, A_VERSION, A_CONFIG, A_CONFIG2};
  for (int r = 0; r < NUM_RINGS; r++) begin
    ro.push_back(ring_addr(r, R_CONS));
    ro.push_back(ring_addr(r, R_STATE));
    ro.push_back(ring_addr(r, R_ERR_CODE));
    ro.push_back(ring_addr(r, R_ERR_ADDR_LO));
    ro.push_back(ring_addr(r, R_ERR_ADDR_HI));
    ro.push_back(ring_addr(r, R_DONE_COUNT));
    ro.push_back(ring_addr(r, 6'h34));  // BW_LEVEL
  end
  foreach (ro[i]) begin
    wr(ro[i], 32'hFFFF_FFFF);
    wr(ro[i], rnd(), 4'(rnd()));
    wr(ro[i], rnd(), 4'h0);
    rd(ro[i], d);
  end
  // Global RW registers.
  rw_lanes(A_CTRL);
  rw_lanes(A_ATTR);
  rw_lanes(A_IRQ_ENABLE);
  // Ring registers in IDLE: CTRL with SIZE 0, SIZE, CTRL with SIZE >= 2, PROD, BASE.
  for (int r = 0; r < NUM_RINGS; r++) begin
    ring_ctrl_writes(r, 1'b0);
    a = ring_addr(r, R_SIZE);
    wr(a, 32'h0);
    wr(a, 32'h1);
    wr(a, 32'hFFFF_0001);
    wr(a, 32'h0000_0000, 4'h0);
    wr(a, 32'h0000_0002, 4'b0010);
    wr(a, 32'hFFFF_FFFF);
    rd(a, d);
    wr(a, 32'h0001_2345);
    rd(a, d);
    wr(a, 32'h0000_0000, 4'b0010);  // merged 0x0045
    rd(a, d);
    wr(a, 32'h0000_0001, 4'b0001);  // merged 0x0001: refused
    wr(a, 32'h0000_0000, 4'b0001);  // merged 0x0000: refused
    wr(a, 32'h0000_1200, 4'b0010);  // merged 0x1245
    rd(a, d);
    wr(a, 32'h0000_0000, 4'b1100);  // reserved bytes only: accepted, PROD to 0
    wr(a, 32'h0000_0000, 4'b0000);  // PSTRB = 0: no change
    rd(a, d);
    ring_ctrl_writes(r, 1'b1);
    a = ring_addr(r, R_PROD);
    wr(a, 32'h0000_1244);
    rd(a, d);
    wr(a, 32'h0000_1245);
    wr(a, 32'h0000_FFFF);
    wr(a, 32'hFFFF_0010);
    rd(a, d);
    wr(a, 32'h0000_0033, 4'b0001);
    wr(a, 32'h0000_1300, 4'b0010);  // merged 0x1333: refused
    wr(a, 32'h0000_0000, 4'b0010);
    rd(a, d);
    wr(a, 32'h0000_0000, 4'b0000);
    wr(ring_addr(r, R_SIZE), 32'h0000_0040);  // PROD back to 0
    rd(a, d);
    repeat (8) begin
      wr(a, rnd() % 'h50, 4'(rnd()));
      rd(a, d);
    end
    rw_lanes(ring_addr(r, R_BASE_LO));
    rw_lanes(ring_addr(r, R_BASE_HI));
  end
  // PSTRB = 0 on SIZE of a configurable ring changes nothing ("General rules"): PROD keeps
  // its value.
  for (int r = 0; r < NUM_RINGS; r++) begin
    wr(ring_addr(r, R_SIZE), 32'h0000_0040);
    wr(ring_addr(r, R_PROD), 32'h0000_0005);
    wr(ring_addr(r, R_SIZE), 32'h0000_0040, 4'h0);
    rd_chk(ring_addr(r, R_SIZE), 32'h0000_0040);
    rd_chk(ring_addr(r, R_PROD), 32'h0000_0005);
  end
  // Refused writes by ring state: BASE_LO, BASE_HI and SIZE in each state; PROD and CTRL in
  // every state.
  for (int r = 0; r < NUM_RINGS; r++) begin
    for (int s = 0; s < 6; s++) begin
      set_state(r, vtm_ring_state_e'(s));
      wr(ring_addr(r, R_BASE_LO), rnd());
      wr(ring_addr(r, R_BASE_HI), rnd(), 4'(rnd()));
      wr(ring_addr(r, R_SIZE), 2 + rnd() % 100);
      rd(ring_addr(r, R_SIZE), d);
      wr(ring_addr(r, R_PROD), 1);
      wr(ring_addr(r, R_CTRL), 32'h0000_0001 | (rnd() & 32'h0F1E));
      rd(ring_addr(r, R_STATE), d);
      rd(ring_addr(r, R_BASE_LO), d);
    end
    set_state(r, RING_IDLE);
  end
  // Ring state inputs read back.
  repeat (3) begin
    for (int r = 0; r < MaxRings; r++) begin
      stat_set[r].state = vtm_ring_state_e'(rnd() % 6);
      stat_set[r].cons = 16'(rnd());
      stat_set[r].err_code = vtm_status_e'(rnd() % 7);
      stat_set[r].err_addr = {8'(rnd()), 32'(rnd())};
      stat_set[r].done_count = rnd();
      stat_set[r].bw_level = rnd();
    end
    core_wait(2);
    for (int r = 0; r < NUM_RINGS; r++) begin
      for (int off = 'h10; off <= 'h34; off += 4) rd(ring_addr(r, 6'(off)), d);
    end
  end
  for (int r = 0; r < MaxRings; r++) stat_set[r] = '0;
  core_wait(2);
  // CTRL: LLR_INV and CG_DIS, reserved bits ignored.
  wr(A_CTRL, 32'hFFFF_FFFF);
  rd(A_CTRL, d);
  wr(A_CTRL, 32'h2, 4'b0001);
  rd(A_CTRL, d);
  wr(A_CTRL, 32'h0);
  // Bandwidth regulation registers of every ring: RATE up to 0x1_0000 with EN, a rate above it
  // refused, BURST from 64, below refused, byte strobes, reserved bits ignored.
  for (int r = 0; r < NUM_RINGS; r++) begin
    wr(ring_addr(r, 6'h2C), 32'h8001_0000);
    rd(ring_addr(r, 6'h2C), d);
    wr(ring_addr(r, 6'h2C), 32'h8001_0001);
    wr(ring_addr(r, 6'h2C), 32'hFFFE_FFFF);
    rd(ring_addr(r, 6'h2C), d);
    wr(ring_addr(r, 6'h2C), 32'h0000_028F, 4'b0001);
    rd(ring_addr(r, 6'h2C), d);
    wr(ring_addr(r, 6'h2C), 32'h0, 4'b1000);
    wr(ring_addr(r, 6'h30), 32'h3F);
    wr(ring_addr(r, 6'h30), 32'h40);
    rd(ring_addr(r, 6'h30), d);
    wr(ring_addr(r, 6'h30), 32'hFFFF_FFFF);
    wr(ring_addr(r, 6'h30), 32'h0000_0100, 4'b0010);
    wr(ring_addr(r, 6'h30), 32'h0000_0000, 4'b0010);
    rd(ring_addr(r, 6'h30), d);
    wr(ring_addr(r, 6'h30), 32'h40);
    wr(ring_addr(r, 6'h2C), 32'h0);
  end
  // W1C: IRQ_STATUS bits one by one, with interrupts enabled and disabled.
  for (int en = 0; en < 2; en++) begin
    wr(A_IRQ_ENABLE, en ? 32'hF : 32'h0);
    for (int k = 0; k < 4; k++) begin
      pulse_evt(4'(1 << k), rnd() % NUM_RINGS);
      rd(A_IRQ_STATUS, d);
      wr(A_IRQ_STATUS, 32'h0);
      wr(A_IRQ_STATUS, 32'(1 << k), 4'h0);
      wr(A_IRQ_STATUS, ~32'(1 << k));
      wr(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110);
      rd(A_IRQ_STATUS, d);
      wr(A_IRQ_STATUS, 32'(1 << k), 4'b0001);
      rd(A_IRQ_STATUS, d);
    end
  end
  // RING_DONE and RING_ERR per ring.
  for (int r = 0; r < NUM_RINGS; r++) begin
    pulse_evt(4'b0011, r);
    rd(A_RING_DONE, d);
    rd(A_RING_ERR, d);
    rd(A_IRQ_STATUS, d);
    wr(A_RING_DONE, 32'h0);
    wr(A_RING_ERR, ~32'(1 << r));
    wr(A_RING_DONE, 32'hFFFF_FFFF, 4'b1110);
    wr(A_RING_ERR, 32'(1 << r), 4'h0);
    rd(A_RING_DONE, d);
    rd(A_RING_ERR, d);
    wr(A_RING_DONE, 32'(1 << r));
    wr(A_RING_ERR, 32'hFFFF_FFFF, 4'b0001);
    wr(A_IRQ_STATUS, 32'h3);
    rd(A_RING_DONE, d);
    rd(A_RING_ERR, d);
  end
  // An event in the cycle of the clearing write: the bit stays set.
  collide_pct = 100;
  repeat (4) begin
    wr(A_IRQ_STATUS, 32'hF);
    wr(A_RING_DONE, 32'hFF);
    wr(A_RING_ERR, 32'hFF);
  end
  collide_pct = 0;
  rd(A_IRQ_STATUS, d);
  rd(A_RING_DONE, d);
  rd(A_RING_ERR, d);
  wr(A_IRQ_STATUS, 32'hF);
  wr(A_RING_DONE, 32'hFF);
  wr(A_RING_ERR, 32'hFF);
  rd(A_IRQ_STATUS, d);
  // Random events with reads and clears.
  evt_pct = 5;
  repeat (60) begin
    a = (rnd() % 2) ? A_IRQ_STATUS : ((rnd() % 2) ? A_RING_DONE : A_RING_ERR);
    if (rnd() % 2) rd(a, d);
    else wr(a, rnd(), 4'(rnd()));
  end
  evt_pct = 0;
  // Debug window: answered by the debug unit, aligned and unaligned.
  repeat (60) begin
    a = 12'h400 + 12'(rnd() % 'hC00);
    if (rnd() % 2) rd(a, d);
    else wr(a, rnd(), 4'(rnd()));
  end
  // PSTRB = 0 writes of every mapped offset.
  for (int off = 0; off < 'h300; off += 4) begin
    if (is_mapped(12'(off))) begin
      wr(12'(off), 32'hFFFF_FFFF, 4'h0);
      rd(12'(off), d);
    end
  end
  require_map();
endtask

task automatic require(bit cond, string what);
  if (!cond) fail($sformatf("the traffic did not exercise: %s", what));
endtask

task automatic require_map();
  require(model.n_unmapped > 100, "unmapped offsets");
  require(model.n_ro_wr >= 3 * (4 + 6 * NUM_RINGS), "writes of every read-only register");
  require(model.n_refused > 10 * NUM_RINGS, "refused writes");
  require(model.n_w1c_clr > 8, "W1C clears");
  require(model.n_collide > 3, "events in the cycle of a clearing write");
  require(model.n_part_strb > 100 && model.n_zero_strb > 50, "partial and zero strobes");
  require(model.n_dbg > 50, "debug window");
  for (int i = 0; i < 6; i++) require(model.n_pulse[i] > NUM_RINGS, $sformatf("pulse %0d", i));
  for (int i = 0; i < 4; i++) require(irq_high[i] > 0, $sformatf("interrupt output %0d", i));
endtask

// One random transfer; wait: whether to wait for its end (always, one transfer in flight).
task automatic random_xfer(int unsigned wr_pct, int unsigned b2b_pct);
  logic [11:0] a;
  logic [31:0] d;
  logic [3:0] s;
  bit e;
  bit l;
  int unsigned p;
  int unsigned r;
  p = rnd() % 100;
  // Mostly rings of this configuration, sometimes any of the eight blocks.
  r = (rnd() % 100 < 85) ? rnd() % NUM_RINGS : rnd() % MaxRings;
  if (p < 25) begin
    a = 12'(4 * (rnd() % 12));
  end else if (p < 60) begin
    a = ring_addr(r, 6'(4 * (rnd() % 11)));
  end else if (p < 72) begin
    a = 12'(4 * (rnd() % 'h100));
  end else if (p < 80) begin
    a = 12'(rnd());
    if (a[1:0] == 2'b00) a[0] = 1'b1;
  end else begin
    a = 12'h400 + 12'(rnd() % 'hC00);
  end
  // Data: small values for the index registers half of the time, so that writes are accepted.
  d = (rnd() % 2) ? rnd() : (rnd() % 40);
  p = rnd() % 100;
  s = (p < 60) ? 4'hF : ((p < 90) ? 4'(rnd()) : 4'h0);
  apb_xfer((rnd() % 100) < wr_pct, a, d, s, ((rnd() % 100) < b2b_pct) ? 0 : 1 + rnd() % 4, d, e, l);
endtask

task automatic test_random();
  int unsigned n;
  int unsigned wr_pct;
  int unsigned b2b_pct;
  if (!$value$plusargs("XFERS=%d", n)) n = 3000;
  // Rings configured so that PROD and CTRL writes can be accepted.
  for (int r = 0; r < NUM_RINGS; r++) wr(ring_addr(r, R_SIZE), 8 + rnd() % 30);
  for (int ph = 0; ph < 4; ph++) begin
    evt_pct = rnd() % 8;
    stat_pct = rnd() % 3;
    collide_pct = 20 + rnd() % 60;
    wr_pct = 30 + rnd() % 50;
    b2b_pct = 20 + rnd() % 70;
    $display("phase %0d: events %0d%%, state changes %0d%%, writes %0d%%, back to back %0d%%", ph,
             evt_pct, stat_pct, wr_pct, b2b_pct);
    repeat (n / 4) random_xfer(wr_pct, b2b_pct);
  end
  evt_pct  = 0;
  stat_pct = 0;
  require(model.n_req >= n, "requests");
  require(model.n_refused > 10, "refused writes");
  require(model.n_ro_wr > 20, "writes of read-only registers");
  require(model.n_unmapped > 100, "unmapped offsets");
  require(model.n_w1c_clr > 10, "W1C clears");
  require(model.n_collide > 0, "events in the cycle of a clearing write");
  require(model.n_part_strb > 100 && model.n_zero_strb > 20, "partial and zero strobes");
  require(model.n_dbg > 100, "debug window");
  for (int i = 0; i < 6; i++) require(model.n_pulse[i] > 0, $sformatf("pulse %0d", i));
  require(b2b > n / 10, "back-to-back transfers");
endtask

bit pause;
bit traffic_idle;
bit traffic_stop;

task automatic traffic();
  traffic_idle = 1'b0;
  while (!traffic_stop) begin
    if (pause) begin
      traffic_idle = 1'b1;
      @(negedge pclk);
    end else begin
      traffic_idle = 1'b0;
      random_xfer(50, 50);
    end
  end
  traffic_idle = 1'b1;
endtask

task automatic test_reset();
  int unsigned rounds;
  int unsigned kind;
  if (!$value$plusargs("RESETS=%d", rounds)) rounds = 12;
  pause = 1'b0;
  traffic_stop = 1'b0;
  for (int r = 0; r < NUM_RINGS; r++) wr(ring_addr(r, R_SIZE), 8 + rnd() % 30);
  fork
    traffic();
    begin
      for (int i = 0; i < rounds; i++) begin
        kind = i % 3;
        evt_pct = 3;
        stat_pct = 1;
        collide_pct = 30;
        repeat (100 + rnd() % 500) @(negedge pclk);
        // Half of the resets fall into an access phase.
        if (rnd() % 2) begin
          for (int w = 0; w < 50 && apb_st != APB_ACCESS; w++) @(negedge clk);
          core_wait(rnd() % 4);
        end
        pause = 1'b1;
        $display("core cycle %0d: reset round %0d, kind %0d, requester state %0d", core_cycle, i,
                 kind, apb_st);
        case (kind)
          0: begin
            assert_reset(1'b1, 1'b1);
            n_resets_both++;
          end
          1: begin
            // The core domain alone: the register file's outputs at their reset values while
            // the APB side runs (checked every core cycle), then the APB domain as well.
            assert_reset(1'b1, 1'b0);
            core_wait(4 + rnd() % 30);
            assert_reset(1'b0, 1'b1);
            n_resets_core++;
          end
          default: begin
            // The APB domain alone (the integration guide: not supported while the core
            // domain runs; a transfer in progress is lost): PREADY stays low and the
            // registers keep their values while the core domain runs with events and ring
            // state changes (checked every core cycle; a request that reaches the core
            // domain meanwhile is followed by the model and counted), then the core domain
            // as well. The crossing's toggles no longer match during this window, which the
            // bound assertions do not allow for (vtm_cdc_handshake: both resets are asserted
            // together): they are off from here until both domains are out of reset
            // (Verilator's $assertoff acts on every assertion).
            $assertoff(0);
            assert_reset(1'b0, 1'b1);
            repeat (3 + rnd() % 10) @(negedge pclk);
            assert_reset(1'b1, 1'b0);
            n_resets_apb++;
          end
        endcase
        repeat (3 + rnd() % 3) @(negedge pclk);
        repeat (3) @(negedge clk);
        // No event or ring state change until the reset values are read.
        evt_pct = 0;
        stat_pct = 0;
        collide_pct = 0;
        release_resets();
        resume();
        $asserton(0);
        while (!traffic_idle) @(negedge pclk);
        check_reset_values();
        for (int r = 0; r < NUM_RINGS; r++) wr(ring_addr(r, R_SIZE), 8 + rnd() % 30);
        pause = 1'b0;
      end
      traffic_stop = 1'b1;
    end
  join
  require(n_resets_both + n_resets_core + n_resets_apb == rounds, "reset rounds");
  require(n_resets_core > 0 && n_resets_apb > 0 && n_resets_both > 0, "each reset kind");
  require(n_lost > 0, "a transfer lost to a reset");
  require(model.n_req > 200, "requests");
endtask

// regs_ctrl_start (ring CTRL, ENABLE: 1 starts the ring only in a write with DRAIN, ABORT and
// STEP 0): on every ring, CTRL writes with ENABLE = 1 and DRAIN, ABORT or STEP (each alone, with
// STEP_MODE, and together) and the plain ENABLE = 1 write (with and without STEP_MODE), with
// PSTRB 1111, 0001 and 0011, in each of the six ring states, then across a change of the ring
// state from RUNNING or DRAINING to HALTED or STOPPED placed cycle by cycle around the write.
// Each write's pulses are counted on the core side and checked against the field rules:
// enable_set only for ENABLE = 1 with DRAIN, ABORT and STEP 0, drain_req, abort_req and step_req
// for their bits, no enable_clr; a write with ENABLE = 1 while SIZE is below 2 is refused and
// sends nothing; the read-back holds ENABLE and STEP_MODE as written and 0 in the W1P bits.
localparam logic [31:0] C_ENABLE = 32'h01;
localparam logic [31:0] C_DRAIN = 32'h02;
localparam logic [31:0] C_ABORT = 32'h04;
localparam logic [31:0] C_STEP_MODE = 32'h08;
localparam logic [31:0] C_STEP = 32'h10;

int unsigned n_start_writes;  // CTRL writes checked by ctrl_start_write
int unsigned n_start_sent;  // of them, writes that had to send enable_set
int unsigned n_start_refused;  // of them, writes that had to be refused

// One CTRL write of ring r (ENABLE = 1 in data, PSTRB[0] set) and the pulses it must send.
task automatic ctrl_start_write(int r, logic [31:0] data, logic [3:0] strb, bit refused,
                                string where);
  bit e;
  logic [31:0] d;
  int unsigned exp[5];
  string what;
  what = $sformatf("%s: ring %0d CTRL write %08h strb %b", where, r, data, strb);
  if (!data[0] || !strb[0]) begin
    fail($sformatf("%s: not a write with ENABLE = 1 in byte 0", what));
    return;
  end
  exp[0] = (!refused && !data[1] && !data[2] && !data[4]) ? 1 : 0;
  exp[1] = 0;
  exp[2] = refused ? 0 : 32'(data[1]);
  exp[3] = refused ? 0 : 32'(data[2]);
  exp[4] = refused ? 0 : 32'(data[4]);
  pulse_seen_clear();
  wr_err(ring_addr(r, R_CTRL), data, strb, e);
  core_wait(4);
  n_start_writes++;
  if (exp[0] != 0) n_start_sent++;
  if (refused) n_start_refused++;
  if (e !== refused) fail($sformatf("%s: PSLVERR %b, expected %b", what, e, refused));
  for (int k = 0; k < 5; k++) begin
    if (pulse_seen[r][k] != exp[k]) begin
      fail($sformatf(
           "%s: %0d %s pulses, expected %0d",
           what,
           pulse_seen[r][k],
           k == 0 ? "enable_set" : k == 1 ? "enable_clr" : k == 2 ? "drain_req" :
               k == 3 ? "abort_req" : "step_req",
           exp[k]
           ));
    end
  end
  for (int q = 0; q < NUM_RINGS; q++) begin
    if (q != r && pulse_seen[q][0] + pulse_seen[q][1] + pulse_seen[q][2] + pulse_seen[q][3] +
        pulse_seen[q][4] != 0) begin
      fail($sformatf("%s: control pulses on ring %0d", what, q));
    end
  end
  if (!refused) begin
    rd(ring_addr(r, R_CTRL), d);
    if (d[4:0] !== {1'b0, data[3], 2'b00, 1'b1}) begin
      fail($sformatf("%s: CTRL reads %08h", what, d));
    end
  end
endtask

task automatic test_ctrl_start();
  logic [31:0] cmds[$];
  logic [3:0] strbs[3] = '{4'hF, 4'b0001, 4'b0011};
  vtm_ring_state_e from[4] = '{RING_RUNNING, RING_DRAINING, RING_RUNNING, RING_DRAINING};
  vtm_ring_state_e to[4] = '{RING_HALTED, RING_STOPPED, RING_STOPPED, RING_HALTED};
  logic [31:0] sweep[4];
  logic [31:0] w;
  n_start_writes = 0;
  n_start_sent = 0;
  n_start_refused = 0;
  cmds = '{
      C_ENABLE,
      C_ENABLE | C_STEP_MODE,
      C_ENABLE | C_DRAIN,
      C_ENABLE | C_ABORT,
      C_ENABLE | C_STEP,
      C_ENABLE | C_STEP_MODE | C_DRAIN,
      C_ENABLE | C_STEP_MODE | C_ABORT,
      C_ENABLE | C_STEP_MODE | C_STEP,
      C_ENABLE | C_DRAIN | C_ABORT,
      C_ENABLE | C_DRAIN | C_ABORT | C_STEP,
      C_ENABLE | C_STEP_MODE | C_DRAIN | C_ABORT | C_STEP
  };
  // The write each sweep places across the state change: DRAIN against a halt, ABORT against the
  // end of a drain, STEP (single-step mode) against a halt, and all three against a stop.
  sweep = '{
      C_ENABLE | C_DRAIN,
      C_ENABLE | C_ABORT,
      C_ENABLE | C_STEP_MODE | C_STEP,
      C_ENABLE | C_DRAIN | C_ABORT | C_STEP
  };
  for (int r = 0; r < NUM_RINGS; r++) begin
    // SIZE 0 after reset: every one of them is refused.
    foreach (cmds[i]) ctrl_start_write(r, cmds[i] | 32'h0000_0500, 4'hF, 1'b1, "SIZE 0");
    wr(ring_addr(r, R_SIZE), 32'd8);
    for (int s = 0; s < 6; s++) begin
      set_state(r, vtm_ring_state_e'(s));
      foreach (cmds[i]) begin
        foreach (strbs[k]) begin
          w = cmds[i] | {20'h0, 4'(rnd()), 8'h0};
          ctrl_start_write(r, w, strbs[k], 1'b0, $sformatf("state %0d", s));
        end
      end
    end
    // Across a state change: the ring state input changes `off` core cycles after the write is
    // handed to the APB requester (the request reaches the core domain a few cycles later).
    for (int j = 0; j < 4; j++) begin
      for (int off = 0; off < 24; off++) begin
        set_state(r, from[j]);
        fork
          ctrl_start_write(r, sweep[j] | 32'h0000_0100, 4'hF, 1'b0, $sformatf(
                           "state %0d to %0d after %0d cycles", from[j], to[j], off));
          begin
            core_wait(off);
            stat_set[r].state = to[j];
          end
        join
      end
    end
    set_state(r, RING_IDLE);
  end
  require(n_start_writes == NUM_RINGS * (11 + 6 * 11 * 3 + 4 * 24), "every CTRL write of the test");
  require(n_start_sent == NUM_RINGS * 6 * 2 * 3, "the plain ENABLE = 1 writes");
  require(n_start_refused == NUM_RINGS * 11, "the refused writes");
  require(model.n_pulse[0] == n_start_sent, "enable_set in the model for the plain writes only");
endtask
