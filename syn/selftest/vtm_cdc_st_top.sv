// vtm_cdc_st_top: small test design for the crossing check of the layout flow's timing report
//   (make synth-cdc-selftest): the block's reset synchronisers and APB crossing (vtm_apb_cdc)
//   with a one-register stand-in for the register file, under the block's port names, so that
//   syn/vtm.sdc constrains it as it does the top.
// Function: an APB write to offset 0 loads the register's strobed bytes with those of the write
//   data XOR m_axi_rdata_i; a read returns the register; an access to any other offset answers
//   with an error. irq_done_o and m_axi_wdata_o are the register's bit 0 and value.
// Latency: that of vtm_apb_cdc; the register answers in the cycle after the request.
// Handshakes: APB4 on pclk_i (vtm_apb_cdc); the register file's request and answer on clk_i.
module vtm_cdc_st_top
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
(
    // Core clock and reset
    input  logic              clk_i,
    input  logic              rst_ni,
    // APB clock and reset
    input  logic              pclk_i,
    input  logic              presetn_i,
    // DFT
    input  logic              test_mode_i,
    // APB4 subordinate (pclk_i domain)
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [APB_AW-1:0] paddr_i,
    input  logic [APB_DW-1:0] pwdata_i,
    input  logic [APB_SW-1:0] pstrb_i,
    input  logic [       2:0] pprot_i,
    output logic [APB_DW-1:0] prdata_o,
    output logic              pready_o,
    output logic              pslverr_o,
    // Core-domain input and outputs (clk_i domain)
    input  logic [APB_DW-1:0] m_axi_rdata_i,
    output logic [APB_DW-1:0] m_axi_wdata_o,
    output logic              irq_done_o
);

  logic                      core_rst_n;
  logic                      apb_rst_n;
  logic                      cdc_st_req_valid;
  vtm_reg_req_t              cdc_st_req;
  vtm_reg_rsp_t              st_cdc_rsp_q;
  logic                      st_write;
  logic         [APB_DW-1:0] st_strb_mask;
  logic         [APB_DW-1:0] st_reg_d;
  logic         [APB_DW-1:0] st_reg_q;

  vtm_rst_sync u_core_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (core_rst_n)
  );

  vtm_rst_sync u_apb_rst_sync (
      .clk_i      (pclk_i),
      .rst_ni     (presetn_i),
      .test_mode_i(test_mode_i),
      .rst_no     (apb_rst_n)
  );

  vtm_apb_cdc u_apb_cdc (
      .pclk_i              (pclk_i),
      .presetn_i           (apb_rst_n),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .clk_i               (clk_i),
      .rst_ni              (core_rst_n),
      .cdc_regs_req_valid_o(cdc_st_req_valid),
      .cdc_regs_req_o      (cdc_st_req),
      .regs_cdc_rsp_i      (st_cdc_rsp_q)
  );

  assign st_write = cdc_st_req_valid & cdc_st_req.write & (cdc_st_req.addr == '0);
  assign st_strb_mask = vtm_strb_mask(cdc_st_req.strb);
  assign st_reg_d = ((cdc_st_req.wdata ^ m_axi_rdata_i) & st_strb_mask)
      | (st_reg_q & ~st_strb_mask);

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      st_reg_q <= '0;
    end else if (st_write) begin
      st_reg_q <= st_reg_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cdc_st_req_valid) begin
      st_cdc_rsp_q.rdata  <= st_reg_q;
      st_cdc_rsp_q.slverr <= (cdc_st_req.addr != '0);
    end
  end

  assign m_axi_wdata_o = st_reg_q;
  assign irq_done_o    = st_reg_q[0];

endmodule
