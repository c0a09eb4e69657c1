// rep_group: one group of G > Y_PER_TILE subcarriers sharing one H: sizes, constellation, H and
// the G y vectors as Q4.11 codes in the reference model's int layout, the direction record of
// its TILE_H tile (vtm_model_qr with H and the first Y_PER_TILE y vectors), and its TILE_Y
// tiles (the y vectors Y_PER_TILE .. G-1, Y_PER_TILE per tile, the last one shorter). Expected z
// of a TILE_Y vector: vtm_model_replay with the record; it must also equal the z that
// vtm_model_qr gives for the same H with that y as one of its y vectors (at a random position
// among random other y vectors of the group), which is the bit-exactness of the replay with the
// engine's own y path; a disagreement is a model error. The record entry (rec, rec_gen) is set
// by the job-manager model when it allocates the group. A group may be cut short (abort): only
// the first n_send_tiles TILE_Y tiles are sent.
class rep_group;
  int unsigned id;
  int unsigned nr;
  int unsigned nt;
  int unsigned modu;
  int unsigned g;  // y vectors in the group
  string kind;
  int h[H_INTS];  // h[2 (i nt + k) + 0/1]
  int y[$];  // y[2 (v nr + i) + 0/1], v = 0 .. g-1
  int exp_rec[DIRREC_WORDS];  // bit b of the record in bit b mod 32 of word b / 32
  int exp_r[R_INTS];
  int model_errors;
  string model_msg;
  // TILE_Y tiles.
  int unsigned n_tiles;
  int unsigned n_send_tiles;
  vtm_tile_hdr_t hdr_h;  // header of the TILE_H tile (sent with the record)
  vtm_tile_hdr_t hdr_t[$];  // header of each TILE_Y tile
  bit err_t[$];
  rep_vec vecs[$];  // every TILE_Y vector, in order
  // Record entry and run state (job-manager model, drivers, scoreboard).
  int unsigned rec;
  bit gen;
  bit allocated;
  bit prev_written;  // the entry held a record of an earlier group when this one was allocated
  bit rec_sent;
  longint unsigned rec_offer_cyc;
  longint unsigned rec_xfer_cyc;
  longint unsigned rec_release_cyc;
  int unsigned tiles_disp;
  int unsigned n_acc;
  int unsigned n_out;
  bit free_set;
  longint unsigned free_cyc;

  function new(int unsigned id, int unsigned nr, int unsigned nt, int unsigned modu,
               int unsigned g);
    this.id = id;
    this.nr = nr;
    this.nt = nt;
    this.modu = modu;
    this.g = g;
    kind = "";
    foreach (h[n]) h[n] = 0;
    y.delete();
    for (int unsigned n = 0; n < 2 * nr * g; n++) y.push_back(0);
    n_tiles = (g - Y_PER_TILE + Y_PER_TILE - 1) / Y_PER_TILE;
    n_send_tiles = n_tiles;
    model_errors = 0;
    model_msg = "";
    rec = 0;
    gen = 0;
    allocated = 0;
    prev_written = 0;
    rec_sent = 0;
    tiles_disp = 0;
    n_acc = 0;
    n_out = 0;
    free_set = 0;
  endfunction

  function void set_h(int unsigned i, int unsigned k, int re, int im);
    h[2*(i*nt+k)]   = re;
    h[2*(i*nt+k)+1] = im;
  endfunction

  function void set_y(int unsigned v, int unsigned i, int re, int im);
    y[2*(v*nr+i)]   = re;
    y[2*(v*nr+i)+1] = im;
  endfunction

  function int unsigned tile_n(int unsigned k);
    int unsigned left;
    left = g - Y_PER_TILE - k * Y_PER_TILE;
    return (left > Y_PER_TILE) ? Y_PER_TILE : left;
  endfunction

  // Vectors the test sends (all of them unless the group is cut short).
  function int unsigned n_send_vecs();
    int unsigned n;
    n = 0;
    for (int unsigned k = 0; k < n_send_tiles; k++) n += tile_n(k);
    return n;
  endfunction

  function void model_error(string msg);
    model_errors++;
    if (model_msg == "") model_msg = msg;
  endfunction

  // Runs the reference model for the TILE_H tile and every TILE_Y vector, builds the headers
  // and the vector items. Header fields other than the ones the tile kind fixes are random and
  // constant within a tile.
  function void predict(int unsigned err_permille);
    int yy[Y_INTS];
    int zz[Z_INTS];
    int rr[R_INTS];
    int rec2[DIRREC_WORDS];
    int y1[YV_INTS];
    int z1[ZV_INTS];
    int unsigned n0;
    vtm_tile_hdr_t base;
    n0 = (g < Y_PER_TILE) ? g : Y_PER_TILE;
    foreach (yy[n]) yy[n] = 0;
    for (int unsigned n = 0; n < 2 * nr * n0; n++) yy[n] = y[n];
    if (vtm_model_qr(int'(nr), int'(nt), int'(modu), h, int'(n0), yy, exp_r, zz, exp_rec) != 0)
      model_error("vtm_model_qr rejected the TILE_H tile");
    for (int unsigned b = DIRREC_BITS; b < 32 * DIRREC_WORDS; b++) begin
      if (exp_rec[b/32][b%32]) begin
        model_error($sformatf("model record bit %0d above the record is set", b));
        break;
      end
    end
    base = tb_replay_rand_hdr();
    base.params.nt = NT_W'(nt);
    base.params.nr = NR_W'(nr);
    base.params.modu = vtm_mod_e'(modu);
    hdr_h = base;
    hdr_h.kind = TILE_H;
    hdr_h.nvec = YT_W'(n0);
    hdr_h.group_last = 1'b0;
    hdr_t.delete();
    err_t.delete();
    vecs.delete();
    for (int unsigned k = 0; k < n_tiles; k++) begin
      vtm_tile_hdr_t ht;
      ht = tb_replay_rand_hdr();
      ht.ctx = base.ctx;
      ht.ring = base.ring;
      ht.params = base.params;
      ht.kind = TILE_Y;
      ht.nvec = YT_W'(tile_n(k));
      ht.group_last = (k == n_tiles - 1);
      hdr_t.push_back(ht);
      err_t.push_back(($urandom % 1000) < err_permille);
    end
    for (int unsigned v = Y_PER_TILE; v < g; v++) begin
      rep_vec it;
      int unsigned k;
      int unsigned m;
      int unsigned p;
      k  = (v - Y_PER_TILE) / Y_PER_TILE;
      it = new(this, v, k);
      foreach (y1[n]) y1[n] = 0;
      for (int unsigned n = 0; n < 2 * nr; n++) y1[n] = y[2*v*nr+n];
      if (vtm_model_replay(int'(nr), int'(nt), exp_rec, y1, z1) != 0)
        model_error($sformatf("vtm_model_replay rejected y %0d", v));
      it.exp_z = z1;
      // The engine's own y path: y v at position p of m y vectors.
      m = 1 + $urandom % Y_PER_TILE;
      p = $urandom % m;
      foreach (yy[n]) yy[n] = 0;
      for (int unsigned q = 0; q < m; q++) begin
        int unsigned src;
        src = (q == p) ? v : $urandom % g;
        for (int unsigned n = 0; n < 2 * nr; n++) yy[2*q*nr+n] = y[2*src*nr+n];
      end
      if (vtm_model_qr(int'(nr), int'(nt), int'(modu), h, int'(m), yy, rr, zz, rec2) != 0)
        model_error("vtm_model_qr rejected a tile");
      if (rec2 != exp_rec || rr != exp_r)
        model_error("vtm_model_qr gave another record or R for the same H");
      for (int unsigned n = 0; n < ZV_INTS; n++) begin
        if (zz[ZV_INTS*p+n] != z1[n]) begin
          model_error($sformatf(
                      "y %0d: vtm_model_replay z[%0d][%0d] = %0d, vtm_model_qr %0d",
                      v,
                      n / 2,
                      n % 2,
                      z1[n],
                      zz[ZV_INTS*p+n]
                      ));
        end
      end
      it.data = '0;
      it.data.hdr = hdr_t[k];
      it.data.vec = YT_W'((v - Y_PER_TILE) % Y_PER_TILE);
      it.data.last = ((v - Y_PER_TILE) % Y_PER_TILE == tile_n(k) - 1);
      it.data.err = err_t[k];
      for (int unsigned i = 0; i < nr; i++) begin
        it.data.y[i].re = SAMPLE_W'(y[2*(v*nr+i)]);
        it.data.y[i].im = SAMPLE_W'(y[2*(v*nr+i)+1]);
      end
      vecs.push_back(it);
    end
  endfunction

  // Allocation by the job-manager model: entry and generation in every header.
  function void set_entry(int unsigned e, bit gbit);
    rec = e;
    gen = gbit;
    allocated = 1;
    hdr_h.rec = REC_W'(e);
    hdr_h.rec_gen = gbit;
    foreach (hdr_t[k]) begin
      hdr_t[k].rec = REC_W'(e);
      hdr_t[k].rec_gen = gbit;
    end
    foreach (vecs[n]) begin
      vecs[n].data.hdr.rec = REC_W'(e);
      vecs[n].data.hdr.rec_gen = gbit;
    end
  endfunction

  function logic [DIRREC_BITS-1:0] rec_vec();
    logic [32*DIRREC_WORDS-1:0] w;
    for (int unsigned k = 0; k < DIRREC_WORDS; k++) w[32*k+:32] = exp_rec[k];
    return w[DIRREC_BITS-1:0];
  endfunction

  // First vector index (in vecs) of TILE_Y tile k.
  function int unsigned tile_first(int unsigned k);
    return k * Y_PER_TILE;
  endfunction

  function string sprint();
    return $sformatf("group %0d %0dx%0d mod=%0d G=%0d %s entry %0d gen %0d", id, nr, nt, modu, g,
                     kind, rec, gen);
  endfunction

  function void dump();
    string s;
    s = "";
    for (int n = 0; n < int'(2 * nr * nt); n++) s = {s, $sformatf(" %0d", h[n])};
    $display("  %s H codes (re im, row-major):%s", sprint(), s);
  endfunction
endclass
