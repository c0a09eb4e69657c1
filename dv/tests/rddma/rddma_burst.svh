// rddma_burst: one read burst: as the reference model expects it (command, first beat of the
// command, beats), and, once issued, as the unit sent it (ARID, cycle) with the progress of its
// R beats.
class rddma_burst;
  rddma_cmd cmd;  // null for a burst the reference did not expect
  int unsigned serial;  // AR order
  bit [AXI_AW-1:0] addr;  // ARADDR
  int unsigned len;  // beats (ARLEN + 1)
  int unsigned k0;  // index in the command's beats of the burst's first beat
  int unsigned id;
  longint unsigned t_ar;
  int unsigned beat;  // R beats returned so far
  bit any_err;  // an R beat answered SLVERR or DECERR

  function string sprint();
    return $sformatf(
        "burst addr=0x%010h len=%0d id=%0d (%s, beat %0d)",
        addr,
        len,
        id,
        (cmd == null) ? "unexpected" : cmd.sprint(),
        k0
    );
  endfunction
endclass
