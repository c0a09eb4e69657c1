// vtm_apb_cdc: APB4 subordinate and the single clock domain crossing of the block.
// Function: on the APB clock, takes one transfer at its setup phase (address, write flag and
//   write data are stable from setup to the end of the access phase), passes it to the core
//   clock through a vtm_cdc_handshake, presents it to the register file as a one-cycle request,
//   samples the register file's answer in the next core cycle and returns it through a second
//   vtm_cdc_handshake. PREADY stays low until the answer is back; PRDATA and PSLVERR come from
//   the register file's answer. PSTRB travels with the request (the register file honours it
//   per byte); PPROT is not used (no protection levels).
// Latency: about 3 core cycles to the request, 1 core cycle in the register file, about 3 APB
//   cycles back: an APB transfer takes about 6 APB cycles from its setup phase to PREADY.
// Handshakes: APB4 on pclk_i; on clk_i a request valid pulse (cdc_regs_req_valid_o) answered by
//   regs_cdc_rsp_i in the following cycle, with no back-pressure.
// Reset: presetn_i and rst_ni are the synchronised resets of the two domains, asserted together.
module vtm_apb_cdc
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
(
    // APB clock domain
    input  logic                      pclk_i,
    input  logic                      presetn_i,
    // APB4 subordinate
    input  logic                      psel_i,
    // PENABLE is implied (the transfer is taken from its setup phase, PREADY is raised in its
    // access phase); PPROT has no function in this register file.
    // verilator lint_off UNUSEDSIGNAL
    (* unused *)
    input  logic                      penable_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      pwrite_i,
    input  logic         [APB_AW-1:0] paddr_i,
    input  logic         [APB_DW-1:0] pwdata_i,
    input  logic         [APB_SW-1:0] pstrb_i,
    // verilator lint_off UNUSEDSIGNAL
    (* unused *)
    input  logic         [       2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic         [APB_DW-1:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    // Core clock domain
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Register request to vtm_regs, answered in the next cycle
    output logic                      cdc_regs_req_valid_o,
    output vtm_reg_req_t              cdc_regs_req_o,
    input  vtm_reg_rsp_t              regs_cdc_rsp_i
);

  localparam int unsigned ReqW = $bits(vtm_reg_req_t);
  localparam int unsigned RspW = $bits(vtm_reg_rsp_t);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,  // waiting for a transfer
    APB_WAIT = 2'd1,  // request sent, waiting for the answer
    APB_DONE = 2'd2   // answer registered, PREADY high for this cycle
  } vtm_apb_state_e;

  // APB clock domain.
  vtm_apb_state_e              apb_state_q;
  vtm_apb_state_e              apb_state_d;
  logic                        apb_req_launch;
  logic                        apb_req_ready;
  vtm_reg_req_t                apb_req;
  logic                        apb_rsp_valid;
  logic           [  RspW-1:0] apb_rsp_bits;
  vtm_reg_rsp_t                apb_rsp;
  logic           [APB_DW-1:0] apb_rdata_q;
  logic                        apb_slverr_q;
  // Core clock domain.
  logic           [  ReqW-1:0] core_req_bits;
  logic                        core_req_valid;
  logic                        core_rsp_due_q;
  // Observed by the bound checker only: a response that found the crossing busy would be lost.
  // verilator lint_off UNUSEDSIGNAL
  (* unused *)
  logic                        core_rsp_ready;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------------------------
  // APB side: one transfer at a time; a new one is launched only when the request crossing is
  // idle again (its acknowledge has returned).
  // ---------------------------------------------------------------------------------------------
  assign apb_req_launch = (apb_state_q == APB_IDLE) & psel_i & apb_req_ready;
  assign apb_req.write  = pwrite_i;
  assign apb_req.addr   = paddr_i;
  assign apb_req.wdata  = pwdata_i;
  // A read carries no strobes (APB4: PSTRB is low during a read transfer).
  assign apb_req.strb   = pwrite_i ? pstrb_i : '0;
  assign apb_rsp        = vtm_reg_rsp_t'(apb_rsp_bits);

  always_comb begin
    apb_state_d = apb_state_q;
    case (apb_state_q)
      APB_IDLE: begin
        if (apb_req_launch) begin
          apb_state_d = APB_WAIT;
        end
      end
      APB_WAIT: begin
        if (apb_rsp_valid) begin
          apb_state_d = APB_DONE;
        end
      end
      APB_DONE: begin
        apb_state_d = APB_IDLE;
      end
      default: begin
        apb_state_d = APB_IDLE;
      end
    endcase
  end

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      apb_state_q <= APB_IDLE;
    end else begin
      apb_state_q <= apb_state_d;
    end
  end

  always_ff @(posedge pclk_i) begin
    if (apb_rsp_valid) begin
      apb_rdata_q  <= apb_rsp.rdata;
      apb_slverr_q <= apb_rsp.slverr;
    end
  end

  assign prdata_o  = (apb_state_q == APB_DONE) ? apb_rdata_q : '0;
  assign pslverr_o = (apb_state_q == APB_DONE) & apb_slverr_q;
  assign pready_o  = (apb_state_q == APB_DONE);

  // ---------------------------------------------------------------------------------------------
  // Crossings.
  // ---------------------------------------------------------------------------------------------
  vtm_cdc_handshake #(
      .WIDTH(ReqW)
  ) u_req_cdc (
      .src_clk_i  (pclk_i),
      .src_rst_ni (presetn_i),
      .src_valid_i(apb_req_launch),
      .src_ready_o(apb_req_ready),
      .src_data_i (apb_req),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(core_req_valid),
      .dst_data_o (core_req_bits)
  );

  // The response crossing is idle whenever a request arrives: the APB side accepts the previous
  // response before it launches the next request, which takes longer than the acknowledge.
  vtm_cdc_handshake #(
      .WIDTH(RspW)
  ) u_rsp_cdc (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(core_rsp_due_q),
      .src_ready_o(core_rsp_ready),
      .src_data_i (regs_cdc_rsp_i),
      .dst_clk_i  (pclk_i),
      .dst_rst_ni (presetn_i),
      .dst_valid_o(apb_rsp_valid),
      .dst_data_o (apb_rsp_bits)
  );

  // ---------------------------------------------------------------------------------------------
  // Core side: the register file answers in the cycle after the request.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_rsp_due_q <= 1'b0;
    end else begin
      core_rsp_due_q <= core_req_valid;
    end
  end

  assign cdc_regs_req_valid_o = core_req_valid;
  assign cdc_regs_req_o       = vtm_reg_req_t'(core_req_bits);

endmodule
