// top_replay_abort: a ring abort while a group of that ring is half replayed (both
// configurations). Ring 0 runs 4 x 4 16-QAM, K = 4, 640 vectors with G = 64 (each group one
// TILE_H tile and fifteen TILE_Y tiles), ring 1 a 64-vector job with G = 12 at the same time.
// When the replay has passed at least eight vectors of a ring 0 group to the distributor and not
// the group's last (record-entry monitor, through the bound probes), ring 0 is aborted; at the
// kill a group of ring 0 must still be part-way through the replay. Then, as in
// top_abort_lanes: ring 0 reaches STOPPED with ST_ABORTED, its LLR bytes are a prefix of the
// area and equal the model's, every dispatched vector retires once; ring 1 is bit-exact
// against the model; and once both rings are idle every record entry and R store entry is free.
class top_replay_abort extends top_abort_lanes;
  int unsigned half_at_kill;
  int unsigned entries_at_kill;

  function new(vtm_env env_i);
    super.new(env_i, "top_replay_abort");
  endfunction

  virtual function bit config_ok();
    return need_replay();
  endfunction

  virtual function vtm_job ring0_job();
    return mk(MOD_QAM16, 4, 640, 64);
  endfunction

  virtual function vtm_job ring1_job();
    return mk(MOD_QAM16, 4, 64, 12);
  endfunction

  virtual function void note_kill();
    half_at_kill = env.recmon.ring_half_replayed(0);
    entries_at_kill = env.recmon.ring_entries(0);
  endfunction

  virtual task wait_trigger();
    longint unsigned t0;
    t0 = env.ctl.cycle;
    while (env.recmon.ring_half_replayed(0) < 8 && env.ctl.cycle - t0 < 200_000) @(env.ctl.cb);
    vtm_tb_report::check(env.recmon.ring_half_replayed(0) >= 8,
                         "abort: no group of ring 0 was ever eight vectors into its replay");
  endtask

  virtual function void check_at_kill();
    vtm_tb_report::info($sformatf(
                        {
                          "abort: at the kill ring 0 held %0d record entries, ",
                          "a group %0d vectors into its replay"
                        },
                        entries_at_kill,
                        half_at_kill
                        ));
    vtm_tb_report::check(half_at_kill > 0 && entries_at_kill > 0,
                         "abort: at the kill no group of ring 0 was part-way through the replay");
  endfunction

  virtual function void check_end();
    env.recmon.check_drained("after the abort, both rings idle");
    vtm_tb_report::check(env.recmon.n_free_kill > 0,
                         "abort: no record entry was freed with the aborted context");
  endfunction
endclass
