// rep_env: the rotation replay testbench environment: record driver (QR engine side), y driver
// (tile buffer side), job-manager model, output monitor with its ready pattern and the
// scoreboard, connected by mailboxes and started by run().
class rep_env;
  rep_rec_driver recd;
  rep_y_driver yd;
  rep_jm jm;
  rep_out_monitor mon;
  rep_scoreboard sb;
  mailbox #(rep_vec) accepted;
  mailbox #(rep_out_item) got;

  function new(virtual tb_replay_if vif, int unsigned depth);
    accepted = new();
    got = new();
    recd = new(vif);
    yd = new(vif, accepted);
    jm = new(vif, recd, yd, depth);
    mon = new(vif, got);
    sb = new(vif, accepted, got);
  endfunction

  task run();
    fork
      recd.run();
      yd.run();
      jm.run();
      mon.run();
      sb.run();
    join_none
  endtask

  function int unsigned outstanding();
    return jm.outstanding() + recd.outstanding() + yd.outstanding() + accepted.num() + got.num()
        + sb.pend.size();
  endfunction
endclass
