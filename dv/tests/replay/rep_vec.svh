// rep_vec: one y vector of a TILE_Y tile as the tile buffer hands it to the rotation replay
// (vtm_rep_in_t), with its group, its index in the group, the expected z (reference model) and
// the cycles the test measures.
class rep_vec;
  rep_group grp;
  int unsigned gidx;  // index of the vector in its group (Y_PER_TILE .. G-1)
  int unsigned tile;  // TILE_Y tile of the group, 0 ..
  vtm_rep_in_t data;
  int exp_z[ZV_INTS];  // exp_z[2 i + 0/1]: Re, Im of z[i], 0 at and above nt
  longint unsigned release_cyc;  // earliest cycle the y driver may offer it
  longint unsigned offer_cyc;  // first cycle with tb_rep_valid high for it
  longint unsigned accept_cyc;
  longint unsigned out_xfer_cyc;
  bit offered;
  bit accepted;
  bit offered_early;  // offered while its group's record had not been transferred

  function new(rep_group grp, int unsigned gidx, int unsigned tile);
    this.grp = grp;
    this.gidx = gidx;
    this.tile = tile;
    offered = 0;
    accepted = 0;
    offered_early = 0;
    release_cyc = 0;
  endfunction

  function string sprint();
    return $sformatf("%s y %0d (tile %0d vec %0d)", grp.sprint(), gidx, tile, data.vec);
  endfunction
endclass
