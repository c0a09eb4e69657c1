// dist_tile: one tile as the job-manager model of the distributor testbench dispatches it.
// Function: the tile's engine, header (kind, sizes, group and job flags, record entry), read
//   error flag, R (a TILE_H tile's own R; for a TILE_Y tile the R of its group's TILE_H tile,
//   which the distributor must send with it) and the z of each vector; bookkeeping of the
//   scoreboard (vectors sent and how many of them were killed).
// Latency: none (data holder).
class dist_tile;
  int unsigned   id;
  int unsigned   stream;  // job stream (context) of the job-manager model
  int unsigned   engine;
  vtm_tile_hdr_t hdr;
  bit            err;
  bit            multi;  // its group has more than one tile (holds a record entry)
  bit            reuse_abandoned;  // its group's entry was last left open by an abort
  vtm_rmat_t     r;
  vtm_zvec_t     z                                                                    [Y_PER_TILE];
  int unsigned   n_sent;
  int unsigned   n_killed;
  int unsigned   n_kill_mask;  // vectors killed by the mask (not by the read error)

  function int unsigned nvec();
    return int'(hdr.nvec);
  endfunction

  function bit is_y();
    return hdr.kind == TILE_Y;
  endfunction

  function string sprint();
    return $sformatf(
        "tile %0d (%s engine %0d ctx %0d vec_first %0d nvec %0d rec %0d glast %0b)",
        id,
        is_y() ? "TILE_Y" : "TILE_H",
        engine,
        hdr.ctx,
        hdr.vec_first,
        nvec(),
        hdr.rec,
        hdr.group_last
    );
  endfunction
endclass
