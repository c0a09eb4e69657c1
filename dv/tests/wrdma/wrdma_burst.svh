// wrdma_burst: one AXI4 write burst as the monitor assembles it from the AW, W and B channels,
// with what the scoreboard learns from its bytes (kind, context, vectors whose last byte it
// carries) and its retire or acknowledge.
class wrdma_burst;
  int unsigned n;  // AW handshake order
  int unsigned id;
  bit [AXI_AW-1:0] addr;
  int unsigned len;
  bit [3:0] cache;
  bit [2:0] prot;
  longint unsigned t_awv;  // first cycle of AWVALID for this burst
  longint unsigned t_aw;
  int unsigned beats;
  longint unsigned t_wlast;
  bit w_done;
  bit b_done;
  longint unsigned t_b;
  bit [1:0] resp;
  bit err;
  int kind;  // WB_NONE, WB_LLR, WB_STATUS
  int unsigned ctx;
  wrdma_status st;
  int unsigned nvec_exp;  // vectors whose last byte is in this burst
  wrdma_vec last_vecs[$];
  bit [AXI_AW-1:0] lo;
  bit [AXI_AW-1:0] hi;
  int unsigned nbytes;
  bit retired;
  longint unsigned t_ret;

  function bit [AXI_AW-1:0] end_addr(int unsigned beat_bytes);
    return addr + AXI_AW'((len + 1) * beat_bytes);
  endfunction

  function string sprint();
    string k;
    k = (kind == WB_STATUS) ? "status" : ((kind == WB_LLR) ? "llr" : "?");
    return $sformatf(
        "burst#%0d id=%0d addr=0x%010h len=%0d %s ctx=%0d nvec=%0d resp=%0d",
        n,
        id,
        addr,
        len,
        k,
        ctx,
        nvec_exp,
        resp
    );
  endfunction
endclass
