// lane_stim: makes lane vectors: R and z of a random channel at a given SNR (R of an
// NR x NT Gaussian channel has chi-distributed diagonal and Gaussian entries above it, so no QR
// decomposition is needed), normalised by the constellation constant and quantised to Q5.10,
// and the corner constructions: zero and tiny diagonal entries, equal PEDs (zero R and z, z on
// the slicer thresholds, z on constellation points of a diagonal R with one diagonal value for
// every layer, z = 0), and full-range codes.
class lane_stim;
  int unsigned seq;
  int unsigned kill_permille;  // tag.killed set at dispatch, per mille of vectors

  function new();
    seq = 0;
    kill_permille = 0;
  endfunction

  // Standard normal deviate (Box-Muller on $urandom).
  function real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function int q510(real v);
    real s;
    s = v * 1024.0;
    s = (s >= 0.0) ? s + 0.5 : s - 0.5;
    if (s > 32767.0) return 32767;
    if (s < -32768.0) return -32768;
    return int'($rtoi(s));
  endfunction

  function int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Average energy of the odd-integer grid per complex symbol: 2, 10, 42, 170.
  function real es(int unsigned modu);
    int unsigned big_m;
    big_m = 2 << modu;
    return 2.0 * real'(big_m * big_m - 1) / 3.0;
  endfunction

  function void fill_random(lane_item it, real snr_db);
    real rre[NT_MAX][NT_MAX];
    real rim[NT_MAX][NT_MAX];
    real xre[NT_MAX];
    real xim[NT_MAX];
    real sig;
    real norm;
    int unsigned nr;
    int big_m;
    nr = it.nt + ($urandom % (NR_MAX - it.nt + 1));
    big_m = 2 << it.modu;
    norm = 1.0 / $sqrt(es(it.modu));
    sig = $sqrt($pow(10.0, -snr_db / 10.0) / 2.0);
    for (int i = 0; i < int'(it.nt); i++) begin
      real acc;
      acc = 0.0;
      for (int t = 0; t < int'(nr) - i; t++) begin
        real g1;
        real g2;
        g1 = gauss();
        g2 = gauss();
        acc += (g1 * g1 + g2 * g2) / 2.0;
      end
      rre[i][i] = $sqrt(acc);
      rim[i][i] = 0.0;
      for (int j = i + 1; j < int'(it.nt); j++) begin
        rre[i][j] = gauss() / $sqrt(2.0);
        rim[i][j] = gauss() / $sqrt(2.0);
      end
      xre[i] = real'(2 * urange(0, big_m - 1) - big_m + 1) * norm;
      xim[i] = real'(2 * urange(0, big_m - 1) - big_m + 1) * norm;
    end
    for (int i = 0; i < int'(it.nt); i++) begin
      real zre;
      real zim;
      zre = sig * gauss();
      zim = sig * gauss();
      for (int j = i; j < int'(it.nt); j++) begin
        zre += rre[i][j] * xre[j] - rim[i][j] * xim[j];
        zim += rre[i][j] * xim[j] + rim[i][j] * xre[j];
        it.r[(i*NT_MAX+j)*2]   = q510(rre[i][j] * norm);
        it.r[(i*NT_MAX+j)*2+1] = (i == j) ? 0 : q510(rim[i][j] * norm);
      end
      it.z[2*i]   = q510(zre);
      it.z[2*i+1] = q510(zim);
    end
  endfunction

  // Makes one vector of the given sizes; kind is one of snr, zero_diag, tiny_diag, zero_all,
  // threshold, lattice, zero_z, big.
  function lane_item make(int unsigned nt, int unsigned modu, int unsigned k, real snr_db,
                          string kind);
    lane_item it;
    int big_m;
    it = new();
    it.nt = nt;
    it.modu = modu;
    it.k = k;
    it.kind = kind;
    it.scale = $urandom % 65536;
    it.clip = 1 + ($urandom % 127);
    it.llr_inv = 1'($urandom);
    foreach (it.r[n]) it.r[n] = 0;
    foreach (it.z[n]) it.z[n] = 0;
    big_m = 2 << modu;
    fill_random(it, snr_db);
    case (kind)
      "zero_diag": it.r[(urange(0, int'(nt)-1)*(NT_MAX+1))*2] = 0;
      "tiny_diag": it.r[(urange(0, int'(nt)-1)*(NT_MAX+1))*2] = urange(1, 3);
      "zero_all": begin
        foreach (it.r[n]) it.r[n] = 0;
        foreach (it.z[n]) it.z[n] = 0;
      end
      "threshold": begin
        // Diagonal R, z exactly on a slicer threshold 2k*d: two children of every parent tie,
        // and every parent's children tie with every other parent's.
        for (int i = 0; i < int'(nt); i++) begin
          int d;
          d = urange(64, 2048);
          for (int j = 0; j < NT_MAX; j++) begin
            it.r[(i*NT_MAX+j)*2]   = (i == j) ? d : 0;
            it.r[(i*NT_MAX+j)*2+1] = 0;
          end
          it.z[2*i]   = 2 * urange(-(big_m / 2 - 1), big_m / 2 - 1) * d;
          it.z[2*i+1] = 2 * urange(-(big_m / 2 - 1), big_m / 2 - 1) * d;
        end
      end
      "lattice": begin
        // Diagonal R with the same d on every layer, z on a constellation point (2u+1) d: the
        // first child is exact and its two neighbours tie, at every level and for every parent.
        int d;
        d = urange(64, 2048);
        foreach (it.r[n]) it.r[n] = 0;
        for (int i = 0; i < int'(nt); i++) begin
          it.r[(i*NT_MAX+i)*2] = d;
          it.z[2*i] = (2 * urange(-(big_m / 2), big_m / 2 - 1) + 1) * d;
          it.z[2*i+1] = (2 * urange(-(big_m / 2), big_m / 2 - 1) + 1) * d;
        end
      end
      "zero_z": foreach (it.z[n]) it.z[n] = 0;
      "big": begin
        foreach (it.r[n]) it.r[n] = urange(-32768, 32767);
        foreach (it.z[n]) it.z[n] = urange(-32768, 32767);
      end
      default: ;
    endcase
    it.tag = '0;
    it.tag.ctx = CTX_W'($urandom % CTX_LIMIT);
    it.tag.ring = RING_W'(it.tag.ctx >> 1);
    it.tag.seq = SEQ_W'(seq);
    it.tag.vec_index = VCOUNT_W'(seq);
    it.tag.llr_addr = AXI_AW'(seq * 32);
    it.tag.llr_bytes = LLR_BYTES_W'(nt * it.mbits());
    it.tag.killed = ($urandom % 1000) < kill_permille;
    seq++;
    return it;
  endfunction
endclass
