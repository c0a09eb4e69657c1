// vtm_regs: register file of the block (core clock domain).
// Function: the global registers (identification, configuration, control: LLR sign and clock
//   gating disable, AXI attributes, interrupt status/enable, per-ring done/error bits) and the
//   per-ring registers (base, size, producer index, control, bandwidth rate and burst, and the
//   job manager's consumer index, state, error code and address, done count, token level).
//   Requests at and above 0x400 (counter, trace and capture windows) are answered by the debug
//   unit, which sees the same request. Reads of an unmapped offset and writes to read-only
//   registers answer slverr with read data 0. Refused writes (slverr): BASE_LO, BASE_HI and SIZE
//   while the ring is active, SIZE below 2, PROD not below SIZE, CTRL with enable = 1 while SIZE
//   is below 2, BW_RATE above one beat per cycle, BW_BURST below BW_BURST_MIN. Byte strobes:
//   unstrobed bytes keep RW fields and write 0 into W1C and W1P fields. The ring start command
//   (enable_set) comes only from a CTRL write with enable = 1 and drain, abort and step 0.
// Latency: one request per cycle, answered in the next cycle; register writes and the ring
//   control pulses take effect one cycle after the request; interrupt outputs are registered
//   (one cycle after the status or enable changes).
// Handshakes: request valid pulse from vtm_apb_cdc, response in the next cycle (the debug unit's
//   registered answer, selected here); pulses and levels toward the job manager; single-cycle
//   event pulses from the job manager and the debug unit.
module vtm_regs
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
#(
    parameter int unsigned NUM_QR        = 2,
    parameter int unsigned NUM_LANES     = 4,
    parameter int unsigned K_MAX         = 16,
    parameter vtm_mod_e    MOD_MAX       = MOD_QAM256,
    parameter int unsigned NUM_RINGS     = 8,
    parameter int unsigned AXI_DW        = 128,
    parameter int unsigned TRACE_DEPTH   = 2048,
    parameter int unsigned REORDER_DEPTH = 64
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Register request from vtm_apb_cdc, answered in the next cycle
    input  logic                           cdc_regs_req_valid_i,
    input  vtm_reg_req_t                   cdc_regs_req_i,
    output vtm_reg_rsp_t                   regs_cdc_rsp_o,
    // Answer of the debug unit to the same request, in the next cycle (debug windows)
    input  vtm_reg_rsp_t                   dbg_regs_rsp_i,
    // Ring configuration (levels) and control pulses to vtm_job_mgr
    output vtm_ring_cfg_t  [NUM_RINGS-1:0] regs_jm_ring_cfg_o,
    output vtm_ring_cmd_t  [NUM_RINGS-1:0] regs_jm_ring_cmd_o,
    output logic                           regs_jm_llr_inv_o,
    // CTRL.CG_DIS (level) to the clock gates of vtm_top
    output logic                           regs_cg_dis_o,
    // Ring state (levels) and interrupt events (pulses) from vtm_job_mgr
    input  vtm_ring_stat_t [NUM_RINGS-1:0] jm_regs_ring_stat_i,
    input  vtm_ring_evt_t  [NUM_RINGS-1:0] jm_regs_ring_evt_i,
    // Interrupt events (pulses) from the debug unit
    input  logic                           dbg_regs_cnt_ovf_i,
    input  logic                           dbg_regs_trace_full_i,
    // AXI attributes to the read and write DMA (levels)
    output logic           [          3:0] regs_axi_arcache_o,
    output logic           [          2:0] regs_axi_arprot_o,
    output logic           [          3:0] regs_axi_awcache_o,
    output logic           [          2:0] regs_axi_awprot_o,
    // Level interrupts
    output logic                           irq_done_o,
    output logic                           irq_error_o,
    output logic                           irq_cnt_ovf_o,
    output logic                           irq_trace_full_o
);

  // ---------------------------------------------------------------------------------------------
  // Parameter checks.
  // ---------------------------------------------------------------------------------------------
  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_rings_check
    $error("vtm_regs: NUM_RINGS must be 1..RINGS_LIMIT");
  end
  if (NUM_QR < 1 || NUM_QR > QR_LIMIT) begin : gen_qr_check
    $error("vtm_regs: NUM_QR must be 1..QR_LIMIT");
  end
  if (NUM_LANES < 1 || NUM_LANES > LANES_LIMIT) begin : gen_lanes_check
    $error("vtm_regs: NUM_LANES must be 1..LANES_LIMIT");
  end
  if (K_MAX < 1 || K_MAX > K_LIMIT) begin : gen_k_check
    $error("vtm_regs: K_MAX must be 1..K_LIMIT");
  end
  if (AXI_DW != 64 && AXI_DW != 128) begin : gen_dw_check
    $error("vtm_regs: AXI_DW must be 64 or 128");
  end
  if (TRACE_DEPTH < 2 || (TRACE_DEPTH & (TRACE_DEPTH - 1)) != 0) begin : gen_trace_check
    $error("vtm_regs: TRACE_DEPTH must be a power of two of at least 2");
  end
  if (REORDER_DEPTH < 1 || REORDER_DEPTH > REORDER_LIMIT) begin : gen_rob_check
    $error("vtm_regs: REORDER_DEPTH must be 1..REORDER_LIMIT");
  end

  // ---------------------------------------------------------------------------------------------
  // Constants.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RingSelW = APB_AW - RING_BASE_LSB;
  localparam int RingIdxW = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;
  localparam logic [RingSelW-1:0] RingCount = RingSelW'(NUM_RINGS);
  localparam logic [RING_IDX_W-1:0] SizeMin = 2;
  localparam logic [BW_RATE_W-1:0] BwRateMax = BW_RATE_W'(BW_RATE_MAX);
  localparam logic [BW_BURST_W-1:0] BwBurstMin = BW_BURST_W'(BW_BURST_MIN);
  localparam logic [BW_BURST_W-1:0] BwBurstReset = BW_BURST_W'(BW_BURST_RESET);

  localparam logic [31:0] ConfigValue = {
    8'($clog2(TRACE_DEPTH)),
    4'($clog2(AXI_DW / 8)),
    4'(NUM_RINGS),
    1'b0,
    2'(MOD_MAX),
    5'(K_MAX),
    4'(NUM_LANES),
    4'(NUM_QR)
  };
  localparam logic [31:0] Config2Value = REORDER_DEPTH;

  // AXI_ATTR field positions and reset value (ARCACHE = AWCACHE = bufferable and modifiable).
  localparam logic [31:0] AxiAttrReset = 32'h0000_0303;
  localparam logic [31:0] AxiAttrMask = 32'h0000_7F7F;

  // Bit positions of the ring CTRL register.
  localparam int unsigned RingCtrlEnable = 0;
  localparam int unsigned RingCtrlDrain = 1;
  localparam int unsigned RingCtrlAbort = 2;
  localparam int unsigned RingCtrlStep = 3;
  localparam int unsigned RingCtrlStepPulse = 4;
  localparam int unsigned RingCtrlWeightLsb = 8;

  // ---------------------------------------------------------------------------------------------
  // State.
  // ---------------------------------------------------------------------------------------------
  vtm_ring_cfg_t  [ NUM_RINGS-1:0] ring_cfg_q;
  vtm_ring_cfg_t  [ NUM_RINGS-1:0] ring_cfg_d;
  logic           [ NUM_RINGS-1:0] ring_enable_q;
  logic           [ NUM_RINGS-1:0] ring_enable_d;
  vtm_ring_cmd_t  [ NUM_RINGS-1:0] ring_cmd_q;
  vtm_ring_cmd_t  [ NUM_RINGS-1:0] ring_cmd_d;
  logic           [ NUM_RINGS-1:0] ring_done_q;
  logic           [ NUM_RINGS-1:0] ring_done_d;
  logic           [ NUM_RINGS-1:0] ring_err_q;
  logic           [ NUM_RINGS-1:0] ring_err_d;
  logic           [   IRQ_NUM-1:0] irq_status_q;
  logic           [   IRQ_NUM-1:0] irq_status_d;
  logic           [   IRQ_NUM-1:0] irq_enable_q;
  logic           [   IRQ_NUM-1:0] irq_enable_d;
  logic           [   IRQ_NUM-1:0] irq_q;
  logic                            llr_inv_q;
  logic                            llr_inv_d;
  logic                            cg_dis_q;
  logic                            cg_dis_d;
  logic           [          31:0] axi_attr_q;
  logic           [          31:0] axi_attr_d;
  vtm_reg_rsp_t                    rsp_q;
  vtm_reg_rsp_t                    rsp_d;
  logic                            dbg_sel_q;

  // ---------------------------------------------------------------------------------------------
  // Address decode.
  // ---------------------------------------------------------------------------------------------
  logic                            req_rd;
  logic                            req_wr;
  logic           [    APB_AW-1:0] ring_off;
  logic           [  RingSelW-1:0] ring_sel;
  logic           [  RingIdxW-1:0] ring_idx;
  logic                            ring_hit;
  logic           [    APB_AW-1:0] ring_reg;
  logic           [    APB_DW-1:0] wdata;
  logic           [    APB_DW-1:0] wmask;
  logic           [    APB_DW-1:0] w1;
  logic                            dbg_hit;
  logic           [RING_IDX_W-1:0] wdata_idx;
  logic                            ctrl_run_cmd;
  logic                            ctrl_start;
  vtm_ring_cfg_t                   sel_cfg;
  vtm_ring_stat_t                  sel_stat;
  logic                            sel_enable;
  logic                            sel_config_open;
  logic           [    APB_DW-1:0] glob_rdata;
  logic                            glob_hit;
  logic                            glob_ro;
  logic           [    APB_DW-1:0] ring_rdata;
  logic                            ring_map;
  logic                            ring_ro;
  logic                            ring_refuse;
  logic           [   IRQ_NUM-1:0] irq_event;

  assign req_rd       = cdc_regs_req_valid_i & ~cdc_regs_req_i.write;
  assign req_wr       = cdc_regs_req_valid_i & cdc_regs_req_i.write;
  assign wmask        = vtm_strb_mask(cdc_regs_req_i.strb);
  // W1C and W1P fields: an unstrobed byte writes 0.
  assign w1           = cdc_regs_req_i.wdata & wmask;
  assign dbg_hit      = (cdc_regs_req_i.addr >= REG_CNT_BASE);
  // RW fields: an unstrobed byte keeps the register's current value (its read value).
  assign wdata        = w1 | ((glob_hit ? glob_rdata : ring_rdata) & ~wmask);
  assign wdata_idx    = wdata[RING_IDX_W-1:0];
  assign ring_off     = cdc_regs_req_i.addr - REG_RING_BASE0;
  assign ring_sel     = ring_off[APB_AW-1:RING_BASE_LSB];
  assign ring_idx     = ring_sel[RingIdxW-1:0];
  assign ring_hit     = (cdc_regs_req_i.addr >= REG_RING_BASE0) && (ring_sel < RingCount);
  assign ring_reg     = {{RingSelW{1'b0}}, ring_off[RING_BASE_LSB-1:0]};

  // A CTRL write starts a ring only with ENABLE = 1 in byte 0 and none of DRAIN, ABORT and STEP:
  // those three are meant for a running ring, and such a write must not start a ring that
  // halted or stopped between software's STATE read and the write's arrival.
  assign ctrl_run_cmd = wdata[RingCtrlDrain] | wdata[RingCtrlAbort] | wdata[RingCtrlStepPulse];
  assign ctrl_start   = cdc_regs_req_i.strb[0] & wdata[RingCtrlEnable] & ~ctrl_run_cmd;

  // Selected ring (index clipped to the built rings; ring_hit qualifies every use).
  always_comb begin
    sel_cfg    = ring_cfg_q[0];
    sel_stat   = jm_regs_ring_stat_i[0];
    sel_enable = ring_enable_q[0];
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      if (ring_idx == RingIdxW'(r)) begin
        sel_cfg    = ring_cfg_q[r];
        sel_stat   = jm_regs_ring_stat_i[r];
        sel_enable = ring_enable_q[r];
      end
    end
    sel_config_open = (sel_stat.state == RING_IDLE) || (sel_stat.state == RING_STOPPED) ||
        (sel_stat.state == RING_HALTED);
  end

  // Global registers: read data, hit and read-only flags.
  always_comb begin
    glob_rdata = '0;
    glob_hit   = 1'b1;
    glob_ro    = 1'b0;
    case (cdc_regs_req_i.addr)
      REG_ID: begin
        glob_rdata = VTM_ID_VALUE;
        glob_ro    = 1'b1;
      end
      REG_VERSION: begin
        glob_rdata = VTM_VERSION_VALUE;
        glob_ro    = 1'b1;
      end
      REG_CONFIG: begin
        glob_rdata = ConfigValue;
        glob_ro    = 1'b1;
      end
      REG_CONFIG2: begin
        glob_rdata = Config2Value;
        glob_ro    = 1'b1;
      end
      REG_CTRL: begin
        glob_rdata                       = '0;
        glob_rdata[REG_CTRL_LLR_INV_BIT] = llr_inv_q;
        glob_rdata[REG_CTRL_CG_DIS_BIT]  = cg_dis_q;
      end
      REG_AXI_ATTR:   glob_rdata = axi_attr_q;
      REG_IRQ_STATUS: glob_rdata = 32'(irq_status_q);
      REG_IRQ_ENABLE: glob_rdata = 32'(irq_enable_q);
      REG_RING_DONE:  glob_rdata = 32'(ring_done_q);
      REG_RING_ERR:   glob_rdata = 32'(ring_err_q);
      default:        glob_hit = 1'b0;
    endcase
  end

  // Ring registers: read data, map and read-only flags.
  always_comb begin
    ring_rdata = '0;
    ring_map   = 1'b1;
    ring_ro    = 1'b0;
    case (ring_reg)
      RR_BASE_LO:  ring_rdata = {sel_cfg.base[31:RING_BASE_LSB], {RING_BASE_LSB{1'b0}}};
      RR_BASE_HI:  ring_rdata = 32'(sel_cfg.base[AXI_AW-1:32]);
      RR_SIZE:     ring_rdata = 32'(sel_cfg.size);
      RR_PROD:     ring_rdata = 32'(sel_cfg.prod);
      RR_CONS: begin
        ring_rdata = 32'(sel_stat.cons);
        ring_ro    = 1'b1;
      end
      RR_CTRL: begin
        ring_rdata                              = '0;
        ring_rdata[RingCtrlEnable]              = sel_enable;
        ring_rdata[RingCtrlStep]                = sel_cfg.single_step;
        ring_rdata[RingCtrlWeightLsb+:WEIGHT_W] = sel_cfg.weight;
      end
      RR_STATE: begin
        ring_rdata = 32'(sel_stat.state);
        ring_ro    = 1'b1;
      end
      RR_ERR_CODE: begin
        ring_rdata = 32'(sel_stat.err_code);
        ring_ro    = 1'b1;
      end
      RR_ERR_ADDR_LO: begin
        ring_rdata = sel_stat.err_addr[31:0];
        ring_ro    = 1'b1;
      end
      RR_ERR_ADDR_HI: begin
        ring_rdata = 32'(sel_stat.err_addr[AXI_AW-1:32]);
        ring_ro    = 1'b1;
      end
      RR_DONE_COUNT: begin
        ring_rdata = sel_stat.done_count;
        ring_ro    = 1'b1;
      end
      RR_BW_RATE: begin
        ring_rdata                    = 32'(sel_cfg.bw_rate);
        ring_rdata[RR_BW_RATE_EN_BIT] = sel_cfg.bw_en;
      end
      RR_BW_BURST: ring_rdata = 32'(sel_cfg.bw_burst);
      RR_BW_LEVEL: begin
        ring_rdata = sel_stat.bw_level;
        ring_ro    = 1'b1;
      end
      default:     ring_map = 1'b0;
    endcase
  end

  // Refused ring writes, checked on the merged write data.
  always_comb begin
    ring_refuse = 1'b0;
    case (ring_reg)
      RR_BASE_LO: ring_refuse = ~sel_config_open;
      RR_BASE_HI: ring_refuse = ~sel_config_open;
      RR_SIZE:    ring_refuse = ~sel_config_open || (wdata_idx < SizeMin);
      RR_PROD:    ring_refuse = (wdata_idx >= sel_cfg.size);
      RR_CTRL:    ring_refuse = wdata[RingCtrlEnable] && (sel_cfg.size < SizeMin);
      RR_BW_RATE: ring_refuse = (wdata[BW_RATE_W-1:0] > BwRateMax);
      RR_BW_BURST: ring_refuse = (wdata[BW_BURST_W-1:0] < BwBurstMin);
      default:    ring_refuse = 1'b0;
    endcase
  end

  // Response: read data, or slverr with data 0. The debug windows are answered by vtm_dbg.
  always_comb begin
    rsp_d = '0;
    if (dbg_hit) begin
      rsp_d = '0;
    end else if (glob_hit) begin
      rsp_d.slverr = req_wr & glob_ro;
      rsp_d.rdata  = req_rd ? glob_rdata : '0;
    end else if (ring_hit && ring_map) begin
      rsp_d.slverr = req_wr & (ring_ro | ring_refuse);
      rsp_d.rdata  = req_rd ? ring_rdata : '0;
    end else begin
      rsp_d.slverr = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Global register writes and interrupt status.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    llr_inv_d    = llr_inv_q;
    cg_dis_d     = cg_dis_q;
    axi_attr_d   = axi_attr_q;
    irq_enable_d = irq_enable_q;
    if (req_wr && (cdc_regs_req_i.addr == REG_CTRL)) begin
      llr_inv_d = wdata[REG_CTRL_LLR_INV_BIT];
      cg_dis_d  = wdata[REG_CTRL_CG_DIS_BIT];
    end
    if (req_wr && (cdc_regs_req_i.addr == REG_AXI_ATTR)) begin
      axi_attr_d = wdata & AxiAttrMask;
    end
    if (req_wr && (cdc_regs_req_i.addr == REG_IRQ_ENABLE)) begin
      irq_enable_d = wdata[IRQ_NUM-1:0];
    end
  end

  // Status bits: set by their event, cleared by writing 1; an event in the clearing cycle wins.
  always_comb begin
    irq_event = '0;
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      irq_event[IRQ_JOB_DONE] = irq_event[IRQ_JOB_DONE] | jm_regs_ring_evt_i[r].job_done;
      irq_event[IRQ_JOB_ERR]  = irq_event[IRQ_JOB_ERR] | jm_regs_ring_evt_i[r].job_err;
    end
    irq_event[IRQ_CNT_OVF]    = dbg_regs_cnt_ovf_i;
    irq_event[IRQ_TRACE_FULL] = dbg_regs_trace_full_i;
    irq_status_d              = irq_status_q;
    if (req_wr && (cdc_regs_req_i.addr == REG_IRQ_STATUS)) begin
      irq_status_d = irq_status_q & ~w1[IRQ_NUM-1:0];
    end
    irq_status_d = irq_status_d | irq_event;
  end

  always_comb begin
    ring_done_d = ring_done_q;
    ring_err_d  = ring_err_q;
    if (req_wr && (cdc_regs_req_i.addr == REG_RING_DONE)) begin
      ring_done_d = ring_done_q & ~w1[NUM_RINGS-1:0];
    end
    if (req_wr && (cdc_regs_req_i.addr == REG_RING_ERR)) begin
      ring_err_d = ring_err_q & ~w1[NUM_RINGS-1:0];
    end
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      ring_done_d[r] = ring_done_d[r] | jm_regs_ring_evt_i[r].job_done;
      ring_err_d[r]  = ring_err_d[r] | jm_regs_ring_evt_i[r].job_err;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ring register writes and control pulses.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ring_cfg_d    = ring_cfg_q;
    ring_enable_d = ring_enable_q;
    ring_cmd_d    = '0;
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      if (req_wr && ring_hit && (ring_idx == RingIdxW'(r)) && !ring_refuse) begin
        case (ring_reg)
          RR_BASE_LO:  ring_cfg_d[r].base[31:RING_BASE_LSB] = wdata[31:RING_BASE_LSB];
          RR_BASE_HI:  ring_cfg_d[r].base[AXI_AW-1:32] = wdata[AXI_AW-33:0];
          // A write with PSTRB = 0 changes nothing (register map, general rules), so it does
          // not clear PROD and the consumer index either.
          RR_SIZE: begin
            if (cdc_regs_req_i.strb != '0) begin
              ring_cfg_d[r].size    = wdata_idx;
              ring_cfg_d[r].prod    = '0;
              ring_cmd_d[r].idx_clr = 1'b1;
            end
          end
          RR_PROD:     ring_cfg_d[r].prod = wdata_idx;
          RR_BW_RATE: begin
            ring_cfg_d[r].bw_en   = wdata[RR_BW_RATE_EN_BIT];
            ring_cfg_d[r].bw_rate = wdata[BW_RATE_W-1:0];
          end
          RR_BW_BURST: ring_cfg_d[r].bw_burst = wdata[BW_BURST_W-1:0];
          RR_CTRL: begin
            ring_enable_d[r]          = wdata[RingCtrlEnable];
            ring_cfg_d[r].single_step = wdata[RingCtrlStep];
            ring_cfg_d[r].weight      = wdata[RingCtrlWeightLsb+:WEIGHT_W];
            // The ENABLE pulses come only from a write of byte 0, where the bit is.
            ring_cmd_d[r].enable_set  = ctrl_start;
            ring_cmd_d[r].enable_clr  = cdc_regs_req_i.strb[0] & ~wdata[RingCtrlEnable];
            ring_cmd_d[r].drain_req   = wdata[RingCtrlDrain];
            ring_cmd_d[r].abort_req   = wdata[RingCtrlAbort];
            ring_cmd_d[r].step_req    = wdata[RingCtrlStepPulse];
          end
          default:     ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        ring_cfg_q[r]          <= '0;
        ring_cfg_q[r].bw_burst <= BwBurstReset;
      end
      ring_enable_q <= '0;
      ring_cmd_q    <= '0;
      ring_done_q   <= '0;
      ring_err_q    <= '0;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      irq_q         <= '0;
      llr_inv_q     <= 1'b0;
      cg_dis_q      <= 1'b0;
      axi_attr_q    <= AxiAttrReset;
    end else begin
      ring_cfg_q    <= ring_cfg_d;
      ring_enable_q <= ring_enable_d;
      ring_cmd_q    <= ring_cmd_d;
      ring_done_q   <= ring_done_d;
      ring_err_q    <= ring_err_d;
      irq_status_q  <= irq_status_d;
      irq_enable_q  <= irq_enable_d;
      irq_q         <= irq_status_q & irq_enable_q;
      llr_inv_q     <= llr_inv_d;
      cg_dis_q      <= cg_dis_d;
      axi_attr_q    <= axi_attr_d;
    end
  end

  // Response register: loaded by every request, read by vtm_apb_cdc in the next cycle. For the
  // debug windows the debug unit's registered answer is selected instead.
  always_ff @(posedge clk_i) begin
    if (cdc_regs_req_valid_i) begin
      rsp_q <= rsp_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_sel_q <= 1'b0;
    end else if (cdc_regs_req_valid_i) begin
      dbg_sel_q <= dbg_hit;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------------------------------
  assign regs_cdc_rsp_o     = dbg_sel_q ? dbg_regs_rsp_i : rsp_q;
  assign regs_jm_ring_cfg_o = ring_cfg_q;
  assign regs_jm_ring_cmd_o = ring_cmd_q;
  assign regs_jm_llr_inv_o  = llr_inv_q;
  assign regs_cg_dis_o      = cg_dis_q;
  assign regs_axi_arcache_o = axi_attr_q[3:0];
  assign regs_axi_arprot_o  = axi_attr_q[6:4];
  assign regs_axi_awcache_o = axi_attr_q[11:8];
  assign regs_axi_awprot_o  = axi_attr_q[14:12];
  assign irq_done_o         = irq_q[IRQ_JOB_DONE];
  assign irq_error_o        = irq_q[IRQ_JOB_ERR];
  assign irq_cnt_ovf_o      = irq_q[IRQ_CNT_OVF];
  assign irq_trace_full_o   = irq_q[IRQ_TRACE_FULL];

endmodule
