// wrdma_status: one status write-back request (vtm_status_wr_t) and its state in the
// scoreboard: bytes landed, the burst that carried it, its acknowledge.
class wrdma_status;
  int unsigned id;
  wrdma_job job;  // null for a request not tied to a job of the test
  int unsigned ring;
  bit [AXI_AW-1:0] addr;
  bit [31:0] data;
  bit accepted;
  longint unsigned t_acc;
  int unsigned landed;
  bit [3:0] landed_mask;
  wrdma_burst burst;
  bit acked;
  bit ack_err;

  function vtm_status_wr_t pack();
    vtm_status_wr_t s;
    s.addr = addr;
    s.data = data;
    s.ring = RING_W'(ring);
    return s;
  endfunction

  function string sprint();
    return $sformatf("status#%0d ring=%0d addr=0x%010h data=0x%08h", id, ring, addr, data);
  endfunction
endclass
