// qr_env: the QR engine testbench environment: input driver, distributor-side and replay-side
// monitors with their ready patterns, and the scoreboard, connected by mailboxes and started by
// run().
class qr_env;
  qr_in_driver drv;
  qr_dist_monitor dmon;
  qr_rep_monitor rmon;
  qr_scoreboard sb;
  mailbox #(qr_tile) sent;
  mailbox #(qr_out_vec) got_vec;
  mailbox #(qr_out_rec) got_rec;

  function new(virtual tb_qr_if vif);
    sent = new();
    got_vec = new();
    got_rec = new();
    drv = new(vif, sent);
    dmon = new(vif, got_vec);
    rmon = new(vif, got_rec);
    sb = new(vif, sent, got_vec, got_rec);
  endfunction

  task run();
    fork
      drv.run();
      dmon.run();
      rmon.run();
      sb.run();
    join_none
  endtask

  function int unsigned outstanding();
    return drv.outstanding() + sent.num() + got_vec.num() + got_rec.num() + sb.pend_vec.size()
        + sb.pend_rec.size();
  endfunction
endclass
