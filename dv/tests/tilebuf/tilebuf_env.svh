// tilebuf_env: the tile-buffer testbench environment: command driver (job manager side), read
// driver (read DMA side), QR-side monitor and replay-side monitor with back-pressure, and the
// scoreboard, connected by mailboxes and started by run().
class tilebuf_env;
  tilebuf_rd_driver rd;
  tilebuf_cmd_driver cmd;
  tilebuf_monitor mon;
  tilebuf_rep_monitor rmon;
  tilebuf_scoreboard sb;
  mailbox #(tilebuf_tile) accepted;
  mailbox #(tilebuf_out_item) got;
  mailbox #(tilebuf_rep_item) got_rep;

  function new(virtual tb_tilebuf_if vif, int unsigned lanes, int unsigned slots);
    accepted = new();
    got = new();
    got_rep = new();
    rd = new(vif);
    cmd = new(vif, rd, lanes, slots, accepted);
    mon = new(vif, got);
    rmon = new(vif, got_rep);
    sb = new(vif, accepted, got, got_rep, mon);
  endfunction

  task run();
    fork
      rd.run();
      cmd.run();
      mon.run();
      rmon.run();
      sb.run();
    join_none
  endtask

  function int unsigned outstanding();
    return cmd.outstanding() + rd.outstanding() + accepted.num() + got.num() + got_rep.num() +
        sb.pending.size() + sb.pending_y.size();
  endfunction
endclass
