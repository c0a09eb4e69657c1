// tilebuf_env: the tile-buffer testbench environment: command driver (job manager side), read
// driver (read DMA side), QR-side monitor with back-pressure and scoreboard, connected by
// mailboxes and started by run().
class tilebuf_env;
  tilebuf_rd_driver rd;
  tilebuf_cmd_driver cmd;
  tilebuf_monitor mon;
  tilebuf_scoreboard sb;
  mailbox #(tilebuf_tile) accepted;
  mailbox #(tilebuf_out_item) got;

  function new(virtual tb_tilebuf_if vif, int unsigned lanes);
    accepted = new();
    got = new();
    rd = new(vif);
    cmd = new(vif, rd, lanes, accepted);
    mon = new(vif, got);
    sb = new(vif, accepted, got, mon);
  endfunction

  task run();
    fork
      rd.run();
      cmd.run();
      mon.run();
      sb.run();
    join_none
  endtask

  function int unsigned outstanding();
    return cmd.outstanding() + rd.outstanding() + accepted.num() + got.num() + sb.pending.size();
  endfunction
endclass
