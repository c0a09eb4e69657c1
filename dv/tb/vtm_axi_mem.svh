// vtm_axi_mem: memory image behind the AXI4 port. The testbench writes inputs through the back
// door; the block's writes are committed when their B response is sent with OKAY. It records
// which bytes the block wrote, so that the scoreboard can check that nothing else changed, and
// answers SLVERR or DECERR for accesses that touch an error window.
class vtm_axi_mem;
  bit [7:0] bytes[vtm_addr_t];
  bit written[vtm_addr_t];
  vtm_err_win_t wins[$];
  int unsigned uninit_beats;  // read beats without one initialised byte

  function void write8(vtm_addr_t a, bit [7:0] v);
    bytes[a] = v;
  endfunction

  function void write32(vtm_addr_t a, bit [31:0] v);
    for (int b = 0; b < 4; b++) bytes[a+vtm_addr_t'(b)] = v[8*b+:8];
  endfunction

  function bit is_init(vtm_addr_t a);
    return bytes.exists(a);
  endfunction

  // Content as the block reads it; bytes never written read a pattern of their address.
  function bit [7:0] read8(vtm_addr_t a);
    if (bytes.exists(a)) return bytes[a];
    return a[7:0] ^ a[15:8] ^ 8'h5A;
  endfunction

  function bit [31:0] read32(vtm_addr_t a);
    bit [31:0] v;
    for (int b = 0; b < 4; b++) v[8*b+:8] = read8(a + vtm_addr_t'(b));
    return v;
  endfunction

  function bit was_written(vtm_addr_t a);
    return written.exists(a);
  endfunction

  // A block write, answered OKAY.
  function void commit8(vtm_addr_t a, bit [7:0] v);
    bytes[a]   = v;
    written[a] = 1'b1;
  endfunction

  function int add_window(vtm_addr_t base, longint unsigned size, bit dir, bit [1:0] resp);
    vtm_err_win_t w;
    w.base = base;
    w.size = size;
    w.dir  = dir;
    w.resp = resp;
    wins.push_back(w);
    return wins.size() - 1;
  endfunction

  function void clear_windows();
    wins.delete();
  endfunction

  // Response of a read beat at aligned address a of nbytes.
  function bit [1:0] read_resp(vtm_addr_t a, int unsigned nbytes);
    foreach (wins[i]) begin
      if (wins[i].dir == 1'b0 && a < wins[i].base + vtm_addr_t'(wins[i].size) &&
          wins[i].base < a + vtm_addr_t'(nbytes))
        return wins[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  // Response of a written byte.
  function bit [1:0] write_resp(vtm_addr_t a);
    foreach (wins[i]) begin
      if (wins[i].dir == 1'b1 && a >= wins[i].base && a < wins[i].base + vtm_addr_t'(wins[i].size))
        return wins[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  // True if the aligned beat holds at least one byte the testbench initialised.
  function bit beat_has_init(vtm_addr_t a, int unsigned nbytes);
    for (int unsigned b = 0; b < nbytes; b++) if (bytes.exists(a + vtm_addr_t'(b))) return 1'b1;
    return 1'b0;
  endfunction
endclass
