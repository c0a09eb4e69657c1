// vtm_axi_burst: one AXI4 burst as the memory and the monitor see it (read or write).
class vtm_axi_burst;
  bit is_write;
  int unsigned id;
  vtm_addr_t addr;
  int unsigned len;  // beats - 1
  bit [3:0] cache;
  bit [2:0] prot;
  longint unsigned t_addr;  // core cycle of the address handshake
  longint unsigned t_ready;  // earliest cycle of the first R beat or of B
  longint unsigned t_last;  // cycle of the last W beat
  longint unsigned t_done;  // cycle of RLAST or of B
  int unsigned beat;  // beats transferred so far
  bit have_addr;
  bit w_done;
  bit [1:0] resp;  // worst response of the burst
  bit err;  // a beat or the B answered SLVERR or DECERR
  bit [127:0] wdata[$];
  bit [15:0] wstrb[$];
  longint unsigned seq;  // address handshake order

  function string sprint();
    return $sformatf("%s id=%0d addr=0x%010h len=%0d resp=%0d", is_write ? "WR" : "RD", id, addr,
                     len, resp);
  endfunction
endclass
