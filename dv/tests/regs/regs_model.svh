// regs_model: reference model of the register map below 0x400 (doc/registers.rst: "General
// rules", "Map", "Global registers", "Ring registers"; unit page "vtm_regs (Register file)").
// Function: holds the register state, decodes one register request per core cycle, answers it
//   and predicts the outputs of vtm_regs one core cycle later: read data and slverr, the ring
//   configuration levels, the ring control pulses, LLR_INV, the AXI attributes and the four
//   interrupt outputs. Offsets at and above 0x400 are answered by the debug unit: the model
//   returns the debug unit's answer for them and changes nothing.
//   Every offset, reset value, field mask and access type below is typed in from the register
//   map; nothing is taken from the RTL.
// Timing: step() is called once per core cycle with that cycle's request and inputs; writes and
//   events take effect at the end of the cycle, reads return the state before it; a W1C bit whose
//   event and clearing write fall in the same cycle stays set; each interrupt output is a flop
//   of (IRQ_STATUS and IRQ_ENABLE).
class regs_model;

  // Reset values and fields typed in from doc/registers.rst.
  localparam logic [31:0] ID_VAL = 32'h5654_4D31;
  localparam logic [31:0] VERSION_VAL = 32'h0001_0000;
  localparam logic [31:0] ATTR_RESET = 32'h0000_0303;
  localparam logic [31:0] ATTR_MASK = 32'h0000_7F7F;  // [3:0], [6:4], [11:8], [14:12]
  localparam logic [31:0] CTRL_MASK = 32'h0000_0003;  // LLR_INV, CG_DIS
  localparam logic [31:0] BW_RATE_MASK = 32'h8001_FFFF;  // EN, RATE
  localparam logic [31:0] BW_RATE_MAX = 32'h0001_0000;  // RATE: one beat per cycle
  localparam logic [31:0] BW_BURST_MASK = 32'h0000_FFFF;
  localparam logic [31:0] BW_BURST_RESET = 32'h0000_0040;
  localparam logic [31:0] BW_BURST_LOW = 32'd64;  // smallest BURST accepted
  localparam logic [31:0] IRQ_MASK = 32'h0000_000F;
  localparam logic [31:0] BASE_LO_MASK = 32'hFFFF_FFC0;
  localparam logic [31:0] BASE_HI_MASK = 32'h0000_00FF;
  localparam logic [31:0] IDX_MASK = 32'h0000_FFFF;
  localparam logic [31:0] RCTRL_RW_MASK = 32'h0000_0F09;  // ENABLE, STEP_MODE, WEIGHT
  localparam logic [31:0] RCTRL_W1P_MASK = 32'h0000_0016;  // DRAIN, ABORT, STEP
  localparam int unsigned MAX_RINGS = 8;

  int unsigned num_rings;
  logic [31:0] config_val;
  logic [31:0] config2_val;
  logic [31:0] ring_mask;

  // Register state.
  logic [31:0] ctrl;
  logic [31:0] attr;
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  logic [31:0] ring_done;
  logic [31:0] ring_err;
  logic [31:0] base_lo[MAX_RINGS];
  logic [31:0] base_hi[MAX_RINGS];
  logic [31:0] size[MAX_RINGS];
  logic [31:0] prod[MAX_RINGS];
  logic [31:0] rctrl[MAX_RINGS];
  logic [31:0] bw_rate[MAX_RINGS];
  logic [31:0] bw_burst[MAX_RINGS];

  // Registered outputs expected in the current cycle.
  vtm_ring_cmd_t cmd[MAX_RINGS];
  logic [3:0] irq_out;
  bit rsp_due;
  vtm_reg_rsp_t rsp;

  // What the traffic has exercised (the tests require some of these to be non-zero).
  int unsigned n_req;
  int unsigned n_rd;
  int unsigned n_wr;
  int unsigned n_wr_ok;
  int unsigned n_err;
  int unsigned n_unmapped;
  int unsigned n_ro_wr;
  int unsigned n_refused;
  int unsigned n_dbg;
  int unsigned n_w1c_clr;
  int unsigned n_collide;
  int unsigned n_part_strb;
  int unsigned n_zero_strb;
  int unsigned n_pulse[6];  // enable_set, enable_clr, drain, abort, step, idx_clr
  int unsigned n_evt;

  // Clears of the W1C registers by the request of the current cycle.
  logic [31:0] clr_status;
  logic [31:0] clr_done;
  logic [31:0] clr_err;

  function new(int unsigned nqr, int unsigned nlanes, int unsigned kmax, int unsigned modmax,
               int unsigned nrings, int unsigned axi_dw, int unsigned trace_depth,
               int unsigned reorder_depth);
    num_rings = nrings;
    ring_mask = (nrings >= 32) ? 32'hFFFF_FFFF : ((32'd1 << nrings) - 1);
    // CONFIG: [3:0] NUM_QR, [7:4] NUM_LANES, [12:8] K_MAX, [14:13] MOD_MAX, [19:16] NUM_RINGS,
    // [23:20] log2(AXI_DW / 8), [31:24] log2(TRACE_DEPTH).
    config_val = (nqr & 32'hF) | ((nlanes & 32'hF) << 4) | ((kmax & 32'h1F) << 8) |
        ((modmax & 32'h3) << 13) | ((nrings & 32'hF) << 16) |
        (($clog2(axi_dw / 8) & 32'hF) << 20) | (($clog2(trace_depth) & 32'hFF) << 24);
    config2_val = reorder_depth & 32'hFF;
    reset();
    n_req = 0;
    n_rd = 0;
    n_wr = 0;
    n_wr_ok = 0;
    n_err = 0;
    n_unmapped = 0;
    n_ro_wr = 0;
    n_refused = 0;
    n_dbg = 0;
    n_w1c_clr = 0;
    n_collide = 0;
    n_part_strb = 0;
    n_zero_strb = 0;
    n_evt = 0;
    foreach (n_pulse[i]) n_pulse[i] = 0;
  endfunction

  // rst_ni: every register to its reset value, no pulse, interrupts low, no response due.
  function void reset();
    ctrl = '0;
    attr = ATTR_RESET;
    irq_status = '0;
    irq_enable = '0;
    ring_done = '0;
    ring_err = '0;
    for (int r = 0; r < MAX_RINGS; r++) begin
      base_lo[r] = '0;
      base_hi[r] = '0;
      size[r] = '0;
      prod[r] = '0;
      rctrl[r] = '0;
      bw_rate[r] = '0;
      bw_burst[r] = BW_BURST_RESET;
      cmd[r] = '0;
    end
    irq_out = '0;
    rsp_due = 1'b0;
    rsp = '0;
  endfunction

  static function logic [31:0] strb_mask(logic [3:0] strb);
    logic [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  static function logic [31:0] merge(logic [31:0] cur, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] m;
    m = strb_mask(strb);
    return (cur & ~m) | (wdata & m);
  endfunction

  static function bit is_active(vtm_ring_state_e st);
    return (st == RING_RUNNING) || (st == RING_DRAINING) || (st == RING_ABORTING);
  endfunction

  // Ring index and register offset of a ring-block address; -1 when the address is no mapped
  // ring register.
  function int ring_of(logic [11:0] addr);
    int unsigned a;
    a = addr;
    if (a < 'h100 || a >= 'h300) return -1;
    if (((a - 'h100) >> 6) >= num_rings) return -1;
    return (a - 'h100) >> 6;
  endfunction

  // Configuration levels expected on regs_jm_ring_cfg_o[r].
  function vtm_ring_cfg_t cfg(int r);
    vtm_ring_cfg_t c;
    c.base = {base_hi[r][7:0], base_lo[r][31:6]};
    c.size = size[r][15:0];
    c.prod = prod[r][15:0];
    c.single_step = rctrl[r][3];
    c.weight = rctrl[r][11:8];
    c.bw_en = bw_rate[r][31];
    c.bw_rate = bw_rate[r][16:0];
    c.bw_burst = bw_burst[r][15:0];
    return c;
  endfunction

  // Read value of a mapped offset below 0x400; err = 1 for an unmapped one.
  function void read_reg(logic [11:0] addr, vtm_ring_stat_t stat[MAX_RINGS], output logic [31:0] d,
                         output bit err);
    int r;
    d   = '0;
    err = 1'b0;
    if (addr[1:0] != 2'b00) begin
      err = 1'b1;
      return;
    end
    r = ring_of(addr);
    if (r >= 0) begin
      case (addr[5:0])
        6'h00:   d = base_lo[r] & BASE_LO_MASK;
        6'h04:   d = base_hi[r] & BASE_HI_MASK;
        6'h08:   d = size[r] & IDX_MASK;
        6'h0C:   d = prod[r] & IDX_MASK;
        6'h10:   d = 32'(stat[r].cons);
        6'h14:   d = rctrl[r] & RCTRL_RW_MASK;
        6'h18:   d = 32'(stat[r].state);
        6'h1C:   d = 32'(stat[r].err_code);
        6'h20:   d = stat[r].err_addr[31:0];
        6'h24:   d = 32'(stat[r].err_addr[39:32]);
        6'h28:   d = stat[r].done_count;
        6'h2C:   d = bw_rate[r] & BW_RATE_MASK;
        6'h30:   d = bw_burst[r] & BW_BURST_MASK;
        6'h34:   d = stat[r].bw_level;
        default: err = 1'b1;
      endcase
      return;
    end
    case (addr)
      12'h000: d = ID_VAL;
      12'h004: d = VERSION_VAL;
      12'h008: d = config_val;
      12'h00C: d = config2_val;
      12'h010: d = ctrl & CTRL_MASK;
      12'h014: d = attr & ATTR_MASK;
      12'h020: d = irq_status & IRQ_MASK;
      12'h024: d = irq_enable & IRQ_MASK;
      12'h028: d = ring_done & ring_mask;
      12'h02C: d = ring_err & ring_mask;
      default: err = 1'b1;
    endcase
  endfunction

  // A write below 0x400: updates the state (W1C clears go to clr_*), sets the ring control
  // pulses of the next cycle in cmd_n, returns slverr.
  function bit write_reg(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                         vtm_ring_stat_t stat[MAX_RINGS], ref vtm_ring_cmd_t cmd_n[MAX_RINGS]);
    int r;
    logic [31:0] m;
    logic [31:0] w1;
    logic [31:0] cur;
    bit err;
    m   = strb_mask(strb);
    w1  = wdata & m;  // W1C and W1P fields take the data ANDed with the strobe mask
    err = 1'b0;
    if (addr[1:0] != 2'b00) begin
      n_unmapped++;
      return 1'b1;
    end
    r = ring_of(addr);
    if (r >= 0) begin
      case (addr[5:0])
        6'h00: begin
          cur = merge(base_lo[r] & BASE_LO_MASK, wdata, strb) & BASE_LO_MASK;
          if (is_active(stat[r].state)) err = 1'b1;
          else base_lo[r] = cur;
          if (err) n_refused++;
        end
        6'h04: begin
          cur = merge(base_hi[r] & BASE_HI_MASK, wdata, strb) & BASE_HI_MASK;
          if (is_active(stat[r].state)) err = 1'b1;
          else base_hi[r] = cur;
          if (err) n_refused++;
        end
        6'h08: begin
          cur = merge(size[r] & IDX_MASK, wdata, strb) & IDX_MASK;
          if (is_active(stat[r].state) || (cur < 2)) begin
            err = 1'b1;
            n_refused++;
          end else if (strb != 4'b0000) begin
            // An accepted write also sets PROD (and CONS, the fetch pointer: idx_clr) to 0. A
            // write with PSTRB = 0 changes nothing and answers as a full write of the merged
            // value would ("General rules").
            size[r] = cur;
            prod[r] = '0;
            cmd_n[r].idx_clr = 1'b1;
          end
        end
        6'h0C: begin
          cur = merge(prod[r] & IDX_MASK, wdata, strb) & IDX_MASK;
          if (cur >= (size[r] & IDX_MASK)) begin
            err = 1'b1;
            n_refused++;
          end else begin
            prod[r] = cur;
          end
        end
        6'h14: begin
          cur = merge(rctrl[r] & RCTRL_RW_MASK, wdata, strb) & RCTRL_RW_MASK;
          if (cur[0] && ((size[r] & IDX_MASK) < 2)) begin
            // Refused as a whole: nothing stored, no pulse.
            err = 1'b1;
            n_refused++;
          end else begin
            rctrl[r] = cur;
            // The pulses come only from a write with PSTRB[0] set (byte 0 holds ENABLE,
            // DRAIN, ABORT, STEP_MODE and STEP). ENABLE = 1 starts the ring only in a write
            // with DRAIN, ABORT and STEP 0 (ring CTRL, ENABLE).
            if (strb[0]) begin
              cmd_n[r].enable_set = cur[0] && ((w1 & RCTRL_W1P_MASK) == '0);
              cmd_n[r].enable_clr = !cur[0];
              cmd_n[r].drain_req  = w1[1];
              cmd_n[r].abort_req  = w1[2];
              cmd_n[r].step_req   = w1[4];
            end
          end
        end
        6'h2C: begin
          cur = merge(bw_rate[r] & BW_RATE_MASK, wdata, strb) & BW_RATE_MASK;
          if ((cur & 32'h0001_FFFF) > BW_RATE_MAX) begin
            err = 1'b1;
            n_refused++;
          end else begin
            bw_rate[r] = cur;
          end
        end
        6'h30: begin
          cur = merge(bw_burst[r] & BW_BURST_MASK, wdata, strb) & BW_BURST_MASK;
          if (cur < BW_BURST_LOW) begin
            err = 1'b1;
            n_refused++;
          end else begin
            bw_burst[r] = cur;
          end
        end
        6'h10, 6'h18, 6'h1C, 6'h20, 6'h24, 6'h28, 6'h34: begin
          err = 1'b1;
          n_ro_wr++;
        end
        default: begin
          err = 1'b1;
          n_unmapped++;
        end
      endcase
      return err;
    end
    case (addr)
      12'h000, 12'h004, 12'h008, 12'h00C: begin
        err = 1'b1;
        n_ro_wr++;
      end
      12'h010: ctrl = merge(ctrl & CTRL_MASK, wdata, strb) & CTRL_MASK;
      12'h014: attr = merge(attr & ATTR_MASK, wdata, strb) & ATTR_MASK;
      12'h020: clr_status = w1 & IRQ_MASK;
      12'h024: irq_enable = merge(irq_enable & IRQ_MASK, wdata, strb) & IRQ_MASK;
      12'h028: clr_done = w1 & ring_mask;
      12'h02C: clr_err = w1 & ring_mask;
      default: begin
        err = 1'b1;
        n_unmapped++;
      end
    endcase
    return err;
  endfunction

  // One core cycle. req_valid/req: the request of this cycle; stat, evt, cnt_ovf, trace_full:
  // the inputs of this cycle; dbg: the debug unit's answer to a request of this cycle (seen in
  // the next cycle). Returns in exp the response the request gets (when req_valid).
  function void step(bit req_valid, vtm_reg_req_t req, vtm_ring_stat_t stat[MAX_RINGS],
                     vtm_ring_evt_t evt[MAX_RINGS], bit cnt_ovf, bit trace_full, vtm_reg_rsp_t dbg,
                     output vtm_reg_rsp_t exp);
    vtm_ring_cmd_t cmd_n[MAX_RINGS];
    logic [31:0] set_status;
    logic [31:0] set_done;
    logic [31:0] set_err;
    logic [31:0] d;
    bit err;
    foreach (cmd_n[i]) cmd_n[i] = '0;
    clr_status = '0;
    clr_done = '0;
    clr_err = '0;
    exp = '0;
    // The interrupt flops take the status and enable of this cycle.
    irq_out = irq_status[3:0] & irq_enable[3:0];
    if (req_valid) begin
      n_req++;
      if (req.write) n_wr++;
      else n_rd++;
      if (req.addr >= 12'h400) begin
        exp = dbg;
        n_dbg++;
      end else if (!req.write) begin
        read_reg(req.addr, stat, d, err);
        if (err) n_unmapped++;
        exp.rdata  = err ? 32'h0 : d;
        exp.slverr = err;
      end else begin
        if (req.strb == 4'b0000) n_zero_strb++;
        else if (req.strb != 4'b1111) n_part_strb++;
        err = write_reg(req.addr, req.wdata, req.strb, stat, cmd_n);
        exp.rdata = '0;
        exp.slverr = err;
        if (!err) n_wr_ok++;
      end
      if (exp.slverr) n_err++;
    end
    // Events of this cycle; an event wins over a clearing write of the same cycle.
    set_done = '0;
    set_err  = '0;
    for (int r = 0; r < num_rings; r++) begin
      set_done[r] = evt[r].job_done;
      set_err[r]  = evt[r].job_err;
    end
    set_status = {28'h0, trace_full, cnt_ovf, (set_err != 0), (set_done != 0)};
    if (set_status != 0) n_evt++;
    if (((clr_status & irq_status) != 0) || ((clr_done & ring_done) != 0) ||
        ((clr_err & ring_err) != 0)) begin
      n_w1c_clr++;
    end
    if (((clr_status & set_status) != 0) || ((clr_done & set_done) != 0) ||
        ((clr_err & set_err) != 0)) begin
      n_collide++;
    end
    irq_status = (irq_status & ~clr_status) | set_status;
    ring_done  = (ring_done & ~clr_done) | set_done;
    ring_err   = (ring_err & ~clr_err) | set_err;
    for (int r = 0; r < MAX_RINGS; r++) begin
      cmd[r] = cmd_n[r];
      if (cmd_n[r].enable_set) n_pulse[0]++;
      if (cmd_n[r].enable_clr) n_pulse[1]++;
      if (cmd_n[r].drain_req) n_pulse[2]++;
      if (cmd_n[r].abort_req) n_pulse[3]++;
      if (cmd_n[r].step_req) n_pulse[4]++;
      if (cmd_n[r].idx_clr) n_pulse[5]++;
    end
    rsp_due = req_valid;
    rsp = exp;
  endfunction

endclass
