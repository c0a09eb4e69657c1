// vtm_apb_cdc_chk: assertions for vtm_apb_cdc, bound into every instance (bind below).
// Function: APB4 rules on both sides of the subordinate (PREADY and PSLVERR only in an access
//   phase, the requester holds its transfer until PREADY), the register request is a one-cycle
//   pulse, the response crossing is idle whenever a response is due (else it would be lost), and
//   the crossings' own handshakes (checked further by vtm_cdc_handshake_chk).
module vtm_apb_cdc_chk
  import vtm_pkg::*;
(
    input logic                pclk_i,
    input logic                presetn_i,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [  APB_AW-1:0] paddr_i,
    input logic [  APB_DW-1:0] pwdata_i,
    input logic [APB_DW/8-1:0] pstrb_i,
    input logic [  APB_DW-1:0] prdata_o,
    input logic                pready_o,
    input logic                pslverr_o,
    input logic                clk_i,
    input logic                rst_ni,
    input logic                cdc_regs_req_valid_o,
    input logic                core_rsp_due_q,
    input logic                core_rsp_ready,
    input logic                apb_req_launch,
    input logic                apb_req_ready
);

  a_pready_in_access :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) pready_o |-> psel_i && penable_i)
  else $error("%m: PREADY outside an access phase");

  a_pslverr_with_pready :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) pslverr_o |-> pready_o)
  else $error("%m: PSLVERR without PREADY");

  a_prdata_zero_on_err :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) pslverr_o |-> prdata_o == '0)
  else $error("%m: PRDATA not zero with PSLVERR");

  // The requester side of APB: a transfer is held stable until PREADY.
  a_apb_hold :
  assert property (@(posedge pclk_i) disable iff (!presetn_i)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      {pwrite_i, paddr_i, pwdata_i, pstrb_i}
  ))
  else $error("%m: APB requester changed a transfer before PREADY");

  a_launch_ready :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) apb_req_launch |-> apb_req_ready)
  else $error("%m: request launched into a busy crossing");

  a_req_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cdc_regs_req_valid_o |=> !cdc_regs_req_valid_o)
  else $error("%m: register request longer than one cycle");

  a_rsp_crossing_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_rsp_due_q |-> core_rsp_ready)
  else $error("%m: response due while the response crossing is busy");

  a_known :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) !$isunknown({pready_o, pslverr_o}))
  else $error("%m: PREADY or PSLVERR is X");

endmodule

bind vtm_apb_cdc vtm_apb_cdc_chk u_vtm_apb_cdc_chk (
    .pclk_i              (pclk_i),
    .presetn_i           (presetn_i),
    .psel_i              (psel_i),
    .penable_i           (penable_i),
    .pwrite_i            (pwrite_i),
    .paddr_i             (paddr_i),
    .pwdata_i            (pwdata_i),
    .pstrb_i             (pstrb_i),
    .prdata_o            (prdata_o),
    .pready_o            (pready_o),
    .pslverr_o           (pslverr_o),
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cdc_regs_req_valid_o(cdc_regs_req_valid_o),
    .core_rsp_due_q      (core_rsp_due_q),
    .core_rsp_ready      (core_rsp_ready),
    .apb_req_launch      (apb_req_launch),
    .apb_req_ready       (apb_req_ready)
);
