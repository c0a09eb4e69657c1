// lane_env: the lane testbench environment: stimulus, credit driver, kill-mask driver, output
// monitor and scoreboard (with its path scoreboard, fed by the monitors bound to the level
// stages), connected by mailboxes, started by run().
class lane_env;
  lane_stim stim;
  lane_driver drv;
  lane_kill_driver kill;
  lane_monitor mon;
  lane_scoreboard sb;
  mailbox #(lane_item) sent;
  mailbox #(lane_obs) got;

  function new(virtual tb_lane_if vif, int unsigned in_depth);
    sent = new();
    got  = new();
    stim = new();
    drv  = new(vif, in_depth, sent);
    kill = new(vif);
    mon  = new(vif, got);
    sb   = new(vif, sent, got, kill);
  endfunction

  task run();
    fork
      drv.run();
      kill.run();
      mon.run();
      sb.run();
    join_none
  endtask

  function int unsigned outstanding();
    return drv.to_send.num() + sent.num() + sb.pending.size();
  endfunction
endclass
