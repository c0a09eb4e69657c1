// rddma_cmd: one fetch command (vtm_fetch_cmd_t) as the testbench sent it, with the cycle and
// order in which the unit accepted it.
class rddma_cmd;
  vtm_fetch_cmd_t c;
  int unsigned serial;  // acceptance order
  longint unsigned t_acc;  // cycle of acceptance

  function string sprint();
    return $sformatf(
        "cmd#%0d %s addr=0x%010h nbytes=%0d ctx=%0d ring=%0d eng=%0d slot=%0d elem=%0d",
        serial,
        (c.dest == FETCH_DESC) ? "DESC" : "TILE",
        c.addr,
        c.nbytes,
        c.ctx,
        c.ring,
        c.engine,
        c.slot,
        c.elem
    );
  endfunction
endclass
