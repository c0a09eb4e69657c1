// qr_tile: one TILE_H tile for the QR engine: sizes, H and y as Q4.11 codes in the reference
// model's int layout, the tile header and error flag, the expected R, z and direction record
// from vtm_model_qr, and the cycles the test measures.
class qr_tile;
  int unsigned id;
  int unsigned nr;
  int unsigned nt;
  int unsigned modu;
  int unsigned ny;
  int h[H_INTS];  // h[2 (i nt + k) + 0/1]: Re, Im of H[i][k]
  int y[Y_INTS];  // y[2 (v nr + i) + 0/1]: Re, Im of y_v[i]
  vtm_tile_hdr_t hdr;
  bit err;
  string kind;
  // Column that reaches its vectorings as zero (zero_col: the zero column, zero_h: 0) or as a
  // few LSBs (rank_def, ident_cols: the highest column of the dependent set); -1 for none.
  int dep_col;
  bit dep_zero;  // dep_col is exactly zero in H
  // Expected values.
  int exp_r[R_INTS];  // exp_r[2 (4 i + k) + 0/1]
  int exp_z[Z_INTS];  // exp_z[2 (4 v + i) + 0/1]
  int exp_rec[DIRREC_WORDS];  // bit b of the record in bit b mod 32 of word b / 32
  // Measured (tb_qr_if.cyc).
  longint unsigned grid_cyc;  // cycle the driver was to offer the first element (tile_period)
  longint unsigned first_accept_cyc;  // first element taken by the engine
  longint unsigned last_accept_cyc;
  longint unsigned out_offer_cyc[Y_PER_TILE];  // vector offered (qr_dist_valid)
  longint unsigned out_xfer_cyc[Y_PER_TILE];
  longint unsigned rec_offer_cyc;
  bit has_rec_seen;
  bit bad;  // a mismatch was reported for this tile

  function new(int unsigned id, int unsigned nr, int unsigned nt, int unsigned modu,
               int unsigned ny);
    logic [127:0] rnd;
    this.id = id;
    this.nr = nr;
    this.nt = nt;
    this.modu = modu;
    this.ny = ny;
    kind = "";
    dep_col = -1;
    dep_zero = 0;
    foreach (h[n]) h[n] = 0;
    foreach (y[n]) y[n] = 0;
    rnd = {$urandom, $urandom, $urandom, $urandom};
    hdr = rnd[$bits(vtm_tile_hdr_t)-1:0];
    hdr.kind = TILE_H;
    hdr.params.nt = NT_W'(nt);
    hdr.params.nr = NR_W'(nr);
    hdr.params.modu = vtm_mod_e'(modu);
    hdr.nvec = YT_W'(ny);
    err = 1'b0;
    has_rec_seen = 0;
    bad = 0;
  endfunction

  function bit has_rec();
    return !hdr.group_last;
  endfunction

  function int unsigned elems();
    return nr * nt + ny * nr;
  endfunction

  function void set_h(int unsigned i, int unsigned k, int re, int im);
    h[2*(i*nt+k)]   = re;
    h[2*(i*nt+k)+1] = im;
  endfunction

  function void set_y(int unsigned v, int unsigned i, int re, int im);
    y[2*(v*nr+i)]   = re;
    y[2*(v*nr+i)+1] = im;
  endfunction

  // Sample of input position pos in the input schedule: for row i = 0 .. NR-1, H[i][0 .. NT-1],
  // then y_0[i] .. y_(n-1)[i].
  function vtm_sample_t sample (int unsigned pos);
    int unsigned row_len;
    int unsigned i;
    int unsigned c;
    int unsigned n;
    vtm_sample_t s;
    row_len = nt + ny;
    i = pos / row_len;
    c = pos % row_len;
    if (c < nt) begin
      n = 2 * (i * nt + c);
      s.re = SAMPLE_W'(h[n]);
      s.im = SAMPLE_W'(h[n+1]);
    end else begin
      n = 2 * ((c - nt) * nr + i);
      s.re = SAMPLE_W'(y[n]);
      s.im = SAMPLE_W'(y[n+1]);
    end
    return s;
  endfunction

  // Runs the reference model; returns its status (0 on success).
  function int predict();
    return vtm_model_qr(int'(nr), int'(nt), int'(modu), h, int'(ny), y, exp_r, exp_z, exp_rec);
  endfunction

  function bit rec_bit(int unsigned b);
    return exp_rec[b/32][b%32];
  endfunction

  // Expected Re R[i][k] (Q5.10 code).
  function int r_re(int unsigned i, int unsigned k);
    return exp_r[2*(4*i+k)];
  endfunction

  // Number of set bits in the expected record fields of the vectorings of column j: im[j][i]
  // (direction bits and coarse flag) for i = j .. nr-1, and re[j].
  function int unsigned rec_col_ones(int unsigned j);
    int unsigned n;
    n = 0;
    for (int unsigned i = j; i < nr; i++) begin
      for (int unsigned b = 0; b < 17; b++) n += rec_bit(276 + 17 * (4 * j + i) + b);
    end
    for (int unsigned b = 0; b < 69; b++) n += rec_bit(69 * j + b);
    return n;
  endfunction

  function string sprint();
    return $sformatf(
        "tile %0d %0dx%0d mod=%0d ny=%0d err=%0d rec=%0d %s",
        id,
        nr,
        nt,
        modu,
        ny,
        err,
        has_rec(),
        kind
    );
  endfunction
endclass
