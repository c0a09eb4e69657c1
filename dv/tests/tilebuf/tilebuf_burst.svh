// tilebuf_burst: the beats of one read burst as the read DMA delivers them to the tile buffer:
// beat control (vtm_tb_beat_t) and data, in address order. Beats of one burst are sent in order;
// beats of different bursts may interleave.
class tilebuf_burst;
  tilebuf_tile tile;  // owning tile
  vtm_tb_beat_t beat[$];
  logic [AXI_DW_MAX-1:0] data[$];
  int unsigned next;  // index of the next beat to send
  longint unsigned release_cyc;  // earliest cycle of the first beat

  function new(tilebuf_tile tile);
    this.tile = tile;
    next = 0;
    release_cyc = 0;
  endfunction

  function bit done();
    return next >= beat.size();
  endfunction
endclass
