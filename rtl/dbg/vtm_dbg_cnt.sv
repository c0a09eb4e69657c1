// vtm_dbg_cnt: performance counter bank and its register window (0x400 - 0x7FF).
// Function: CNT_NUM counters of CNT_WIDTH bits (only those of built engines and lanes have
//   flops); each adds its registered increment every cycle while CNT_CTRL.RUN is 1, and a
//   carry out of the top bit sets its sticky overflow flag. CNT_CTRL.CLEAR zeroes every counter
//   and flag in one cycle; a counter write loads it (per byte), taking precedence over its
//   increment in that cycle. CNT_OVF0..2 are W1C; an overflow in the clearing cycle wins.
// Latency: an increment shows in the counter one cycle after inc_i; a register write takes
//   effect at the end of the request cycle; the answer is registered (read one cycle after the
//   request); cnt_ovf_o pulses one cycle after a flag is set.
// Handshakes: win_valid_i is a single-cycle request of this window, answered by rsp_o in the
//   next cycle, no back-pressure; cnt_ovf_o is a single-cycle pulse.
module vtm_dbg_cnt
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_dbg_pkg::*;
#(
    parameter int unsigned NUM_QR    = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned NUM_RINGS = 8
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Register request of the counter window, answered in the next cycle
    input  logic                                      win_valid_i,
    input  vtm_reg_req_t                              req_i,
    output vtm_reg_rsp_t                              rsp_o,
    // Increments of this cycle, registered by the event block; those of counters that are not
    // built are not read
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [CNT_NUM-1:0][CNT_INC_W-1:0] inc_i,
    // verilator lint_on UNUSEDSIGNAL
    // Overflow event to IRQ_STATUS.CNT_OVF
    output logic                                      cnt_ovf_o
);

  if (NUM_QR < 1 || NUM_QR > QR_LIMIT) begin : gen_qr_check
    $error("vtm_dbg_cnt: NUM_QR must be 1..QR_LIMIT");
  end
  if (NUM_LANES < 1 || NUM_LANES > LANES_LIMIT) begin : gen_lanes_check
    $error("vtm_dbg_cnt: NUM_LANES must be 1..LANES_LIMIT");
  end
  if (NUM_RINGS < 1 || NUM_RINGS > RINGS_LIMIT) begin : gen_rings_check
    $error("vtm_dbg_cnt: NUM_RINGS must be 1..RINGS_LIMIT");
  end
  if (CNT_NUM > 32 * CNT_OVF_REGS) begin : gen_ovf_check
    $error("vtm_dbg_cnt: CNT_OVF_REGS registers cannot hold CNT_NUM flags");
  end

  localparam int unsigned OvfW = 32 * CNT_OVF_REGS;

  // Built counters (a constant).
  function automatic logic [CNT_NUM-1:0] mapped_set();
    logic [CNT_NUM-1:0] m;
    for (int unsigned i = 0; i < CNT_NUM; i++) begin
      m[i] = vtm_cnt_mapped(i, NUM_QR, NUM_LANES, NUM_RINGS);
    end
    return m;
  endfunction
  localparam logic [CNT_NUM-1:0] Mapped = mapped_set();

  // ---------------------------------------------------------------------------------------------
  // Request decode.
  // ---------------------------------------------------------------------------------------------
  logic                    req_wr;
  logic [      APB_DW-1:0] wmask;
  logic [      APB_DW-1:0] w1;
  logic [      APB_AW-1:0] cnt_off;
  logic [   CNT_IDX_W-1:0] cnt_idx;
  logic                    cnt_hit;
  // Write selects of counters (and overflow registers) that are not built are not read.
  // verilator lint_off UNUSEDSIGNAL
  logic [     CNT_NUM-1:0] cnt_wr;
  logic [CNT_OVF_REGS-1:0] ovf_wr;
  // verilator lint_on UNUSEDSIGNAL
  logic                    ctrl_wr;
  logic                    clear;
  logic                    run_q;
  logic                    run_d;

  assign req_wr = win_valid_i & req_i.write;
  assign wmask = vtm_strb_mask(req_i.strb);
  assign w1 = req_i.wdata & wmask;
  assign cnt_off = req_i.addr - REG_CNT0;
  assign cnt_idx = cnt_off[CNT_IDX_W+1:2];
  assign cnt_hit = (req_i.addr >= REG_CNT0) && (cnt_off[APB_AW-1:CNT_IDX_W+2] == '0) &&
      (cnt_off[1:0] == 2'b00) && (32'(cnt_idx) < CNT_NUM) && Mapped[cnt_idx];
  assign ctrl_wr = req_wr && (req_i.addr == REG_CNT_CTRL);
  assign clear = ctrl_wr && w1[CNT_CTRL_CLEAR_BIT];

  always_comb begin
    cnt_wr = '0;
    for (int unsigned i = 0; i < CNT_NUM; i++) begin
      cnt_wr[i] = req_wr && cnt_hit && (cnt_idx == CNT_IDX_W'(i));
    end
    ovf_wr[0] = req_wr && (req_i.addr == REG_CNT_OVF0);
    ovf_wr[1] = req_wr && (req_i.addr == REG_CNT_OVF1);
    ovf_wr[2] = req_wr && (req_i.addr == REG_CNT_OVF2);
  end

  always_comb begin
    run_d = run_q;
    if (ctrl_wr && req_i.strb[0]) begin
      run_d = req_i.wdata[CNT_CTRL_RUN_BIT];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters and overflow flags.
  // ---------------------------------------------------------------------------------------------
  logic [CNT_NUM-1:0][CNT_WIDTH-1:0] cnt_q;
  logic [   OvfW-1:0]                ovf_q;
  logic [CNT_NUM-1:0]                carry;

  for (genvar i = 0; i < CNT_NUM; i++) begin : gen_cnt
    if (Mapped[i]) begin : gen_built
      logic [  CNT_WIDTH:0] sum;
      logic [CNT_WIDTH-1:0] cnt_d;
      logic                 ovf_d;
      logic                 ovf_clr;
      assign ovf_clr = w1[i%32] & ovf_wr[i/32];
      always_comb begin
        sum      = {1'b0, cnt_q[i]} + (CNT_WIDTH + 1)'(inc_i[i]);
        carry[i] = run_q & ~cnt_wr[i] & sum[CNT_WIDTH];
        cnt_d    = cnt_q[i];
        if (clear) begin
          cnt_d = '0;
        end else if (cnt_wr[i]) begin
          cnt_d = w1 | (cnt_q[i] & ~wmask);
        end else if (run_q) begin
          cnt_d = sum[CNT_WIDTH-1:0];
        end
      end
      // W1C with set priority; CLEAR wins over both.
      always_comb begin
        ovf_d = (ovf_q[i] & ~ovf_clr) | carry[i];
        if (clear) begin
          ovf_d = 1'b0;
        end
      end
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cnt_q[i] <= '0;
          ovf_q[i] <= 1'b0;
        end else begin
          cnt_q[i] <= cnt_d;
          ovf_q[i] <= ovf_d;
        end
      end
    end else begin : gen_none
      assign cnt_q[i] = '0;
      assign ovf_q[i] = 1'b0;
      assign carry[i] = 1'b0;
    end
  end

  if (OvfW > CNT_NUM) begin : gen_ovf_pad
    assign ovf_q[OvfW-1:CNT_NUM] = '0;
  end

  // The overflow event: any flag set by a carry this cycle (not in a clearing cycle).
  logic ovf_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_evt_q <= 1'b0;
    end else begin
      ovf_evt_q <= (carry != '0) & ~clear;
    end
  end

  assign cnt_ovf_o = ovf_evt_q;

  // ---------------------------------------------------------------------------------------------
  // Read data, registered.
  // ---------------------------------------------------------------------------------------------
  vtm_reg_rsp_t rsp_d;
  vtm_reg_rsp_t rsp_q;

  always_comb begin
    rsp_d = '0;
    if (cnt_hit) begin
      rsp_d.rdata = req_i.write ? '0 : cnt_q[cnt_idx];
    end else begin
      case (req_i.addr)
        REG_CNT_CTRL: rsp_d.rdata = req_i.write ? '0 : 32'(run_q);
        REG_CNT_OVF0: rsp_d.rdata = req_i.write ? '0 : ovf_q[31:0];
        REG_CNT_OVF1: rsp_d.rdata = req_i.write ? '0 : ovf_q[63:32];
        REG_CNT_OVF2: rsp_d.rdata = req_i.write ? '0 : ovf_q[95:64];
        default:      rsp_d.slverr = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_i) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_o = rsp_q;

endmodule
