// qr_stim: makes QR tiles. H and y are Q4.11 codes (16-bit two's complement, 2^11 = 1.0);
// every code is legal. Kinds (H and y together):
//   rand        H parts within +-2.0, y parts within +-8.0 (the range of the backward bound)
//   small       H within +-0.5, y within +-2.0
//   full        H and y anywhere in the 16-bit range (R and z saturate)
//   gauss       Gaussian H (0.5 per part), y = H x + noise for x of the tile's constellation
//   tiny        H and y within +-3 LSB;  tiny_h: H within +-3 LSB, y within +-8.0
//   zero_h, zero_y, zero_col (one column zero), zero_row (one row zero)
//   rank_def    one column an integer combination of two others (or of one, for NT = 2; a zero
//               column for NT = 1)
//   ident_cols  two identical columns
//   dyn_col     each column at its own scale, 2^1 .. 2^15 codes; dyn_row likewise per row;
//               dyn_y   y vectors at scales from 2^1 to 2^15 codes
//   neg_real    Re H negative, Im H zero (every Im pass takes the coarse rotation)
//   real, imag  imaginary (real) parts of H and y zero
//   extreme     every part +32767 or -32768; min: all -32768; max: all +32767
//   identity, neg_identity, diag (random diagonal, zero elsewhere), upper (upper triangular H
//               with real positive diagonal), single (one non-zero entry of H)
//   unit_y      y_v the unit vector e_(v mod NR) times 1.0;  col_y: y_v = column v mod NT of H
class qr_stim;
  int unsigned next_id;
  int unsigned err_permille;  // tiles with the error flag set
  int unsigned rec_permille;  // tiles with group_last = 0 (a direction record follows)

  function new();
    next_id = 0;
    err_permille = 100;
    rec_permille = 500;
  endfunction

  function int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Uniform code in -m .. m, clipped to 16 bits.
  function int code(int m);
    int c;
    c = urange(-m, m);
    if (c > 32767) c = 32767;
    if (c < -32768) c = -32768;
    return c;
  endfunction

  function int clip16(int c);
    if (c > 32767) return 32767;
    if (c < -32768) return -32768;
    return c;
  endfunction

  function real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function int q411(real v);
    real s;
    s = v * 2048.0;
    s = (s >= 0.0) ? s + 0.5 : s - 0.5;
    if (s > 32767.0) return 32767;
    if (s < -32768.0) return -32768;
    return int'($rtoi(s));
  endfunction

  function void fill_h(qr_tile t, int m);
    for (int unsigned i = 0; i < t.nr; i++) begin
      for (int unsigned k = 0; k < t.nt; k++) t.set_h(i, k, code(m), code(m));
    end
  endfunction

  function void fill_y(qr_tile t, int m);
    for (int unsigned v = 0; v < t.ny; v++) begin
      for (int unsigned i = 0; i < t.nr; i++) t.set_y(v, i, code(m), code(m));
    end
  endfunction

  function int hre(qr_tile t, int unsigned i, int unsigned k);
    return t.h[2*(i*t.nt+k)];
  endfunction

  function int him(qr_tile t, int unsigned i, int unsigned k);
    return t.h[2*(i*t.nt+k)+1];
  endfunction

  function void fill(qr_tile t, string kind);
    int unsigned a;
    int unsigned b;
    int unsigned c;
    t.kind = kind;
    fill_h(t, 4096);
    fill_y(t, 16384);
    case (kind)
      "rand":   ;
      "small": begin
        fill_h(t, 1024);
        fill_y(t, 4096);
      end
      "full": begin
        fill_h(t, 32768);
        fill_y(t, 32768);
      end
      "gauss": begin
        int big_m;
        real nrm;
        real xr[NT_MAX];
        real xi[NT_MAX];
        big_m = 2 << t.modu;
        nrm   = 1.0 / $sqrt(2.0 * real'(big_m * big_m - 1) / 3.0);
        for (int unsigned i = 0; i < t.nr; i++) begin
          for (int unsigned k = 0; k < t.nt; k++)
          t.set_h(i, k, q411(0.5 * gauss()), q411(0.5 * gauss()));
        end
        for (int unsigned v = 0; v < t.ny; v++) begin
          for (int unsigned k = 0; k < t.nt; k++) begin
            xr[k] = real'(2 * urange(0, big_m - 1) - big_m + 1) * nrm;
            xi[k] = real'(2 * urange(0, big_m - 1) - big_m + 1) * nrm;
          end
          for (int unsigned i = 0; i < t.nr; i++) begin
            real yr;
            real yi;
            yr = 0.05 * gauss();
            yi = 0.05 * gauss();
            for (int unsigned k = 0; k < t.nt; k++) begin
              real gr;
              real gi;
              gr = real'(hre(t, i, k)) / 2048.0;
              gi = real'(him(t, i, k)) / 2048.0;
              yr += gr * xr[k] - gi * xi[k];
              yi += gr * xi[k] + gi * xr[k];
            end
            t.set_y(v, i, q411(yr), q411(yi));
          end
        end
      end
      "tiny": begin
        fill_h(t, 3);
        fill_y(t, 3);
      end
      "tiny_h": fill_h(t, 3);
      "zero_h": begin
        fill_h(t, 0);
        t.dep_col  = 0;
        t.dep_zero = 1;
      end
      "zero_y": fill_y(t, 0);
      "zero_col": begin
        a = $urandom % t.nt;
        for (int unsigned i = 0; i < t.nr; i++) t.set_h(i, a, 0, 0);
        t.dep_col  = int'(a);
        t.dep_zero = 1;
      end
      "zero_row": begin
        a = $urandom % t.nr;
        for (int unsigned k = 0; k < t.nt; k++) t.set_h(a, k, 0, 0);
      end
      "rank_def": begin
        fill_h(t, 1024);
        if (t.nt == 1) begin
          for (int unsigned i = 0; i < t.nr; i++) t.set_h(i, 0, 0, 0);
          t.dep_col  = 0;
          t.dep_zero = 1;
        end else begin
          int p;
          int q;
          c = $urandom % t.nt;
          a = (c + 1 + $urandom % (t.nt - 1)) % t.nt;
          b = (t.nt > 2) ? a : c;
          while (t.nt > 2 && (b == a || b == c)) b = $urandom % t.nt;
          p = urange(-2, 2);
          q = (b == c) ? 0 : urange(-2, 2);
          if (p == 0 && q == 0) p = 1;
          for (int unsigned i = 0; i < t.nr; i++) begin
            t.set_h(i, c, p * hre(t, i, a) + q * hre(t, i, b), p * him(t, i, a) + q * him(t, i, b));
          end
          // The last column of the dependent set (c, a when p != 0, b when q != 0) reaches its
          // vectorings with only the rounding residue of the earlier passes.
          t.dep_col = int'(c);
          if (p != 0 && int'(a) > t.dep_col) t.dep_col = int'(a);
          if (q != 0 && int'(b) > t.dep_col) t.dep_col = int'(b);
        end
      end
      "ident_cols": begin
        if (t.nt > 1) begin
          a = $urandom % t.nt;
          b = (a + 1 + $urandom % (t.nt - 1)) % t.nt;
          for (int unsigned i = 0; i < t.nr; i++) t.set_h(i, b, hre(t, i, a), him(t, i, a));
          t.dep_col = int'((a > b) ? a : b);
        end
      end
      "dyn_col": begin
        for (int unsigned k = 0; k < t.nt; k++) begin
          int m;
          m = 1 << urange(1, 15);
          for (int unsigned i = 0; i < t.nr; i++) t.set_h(i, k, code(m), code(m));
        end
      end
      "dyn_row": begin
        for (int unsigned i = 0; i < t.nr; i++) begin
          int m;
          m = 1 << urange(1, 15);
          for (int unsigned k = 0; k < t.nt; k++) t.set_h(i, k, code(m), code(m));
        end
      end
      "dyn_y": begin
        for (int unsigned v = 0; v < t.ny; v++) begin
          int m;
          m = 1 << urange(1, 15);
          for (int unsigned i = 0; i < t.nr; i++) t.set_y(v, i, code(m), code(m));
        end
      end
      "neg_real": begin
        for (int unsigned i = 0; i < t.nr; i++) begin
          for (int unsigned k = 0; k < t.nt; k++) t.set_h(i, k, -urange(1, 4096), 0);
        end
      end
      "real": begin
        for (int n = 1; n < H_INTS; n += 2) t.h[n] = 0;
        for (int n = 1; n < Y_INTS; n += 2) t.y[n] = 0;
      end
      "imag": begin
        for (int n = 0; n < H_INTS; n += 2) t.h[n] = 0;
        for (int n = 0; n < Y_INTS; n += 2) t.y[n] = 0;
      end
      "extreme": begin
        for (int n = 0; n < int'(2 * t.nr * t.nt); n++) t.h[n] = ($urandom % 2) ? 32767 : -32768;
        for (int n = 0; n < int'(2 * t.nr * t.ny); n++) t.y[n] = ($urandom % 2) ? 32767 : -32768;
      end
      "min": begin
        for (int n = 0; n < int'(2 * t.nr * t.nt); n++) t.h[n] = -32768;
        for (int n = 0; n < int'(2 * t.nr * t.ny); n++) t.y[n] = -32768;
      end
      "max": begin
        for (int n = 0; n < int'(2 * t.nr * t.nt); n++) t.h[n] = 32767;
        for (int n = 0; n < int'(2 * t.nr * t.ny); n++) t.y[n] = 32767;
      end
      "identity", "neg_identity", "diag", "upper": begin
        for (int unsigned i = 0; i < t.nr; i++) begin
          for (int unsigned k = 0; k < t.nt; k++) begin
            if (i == k) begin
              if (kind == "identity") t.set_h(i, k, 2048, 0);
              else if (kind == "neg_identity") t.set_h(i, k, -2048, 0);
              else if (kind == "diag") t.set_h(i, k, code(4096), code(4096));
              else t.set_h(i, k, urange(1, 4096), 0);
            end else if (kind == "upper" && k > i) begin
              t.set_h(i, k, code(4096), code(4096));
            end else begin
              t.set_h(i, k, 0, 0);
            end
          end
        end
      end
      "single": begin
        int re;
        int im;
        re = code(32768);
        im = code(32768);
        fill_h(t, 0);
        t.set_h($urandom % t.nr, $urandom % t.nt, re, im);
      end
      "unit_y": begin
        fill_y(t, 0);
        for (int unsigned v = 0; v < t.ny; v++) t.set_y(v, v % t.nr, 2048, 0);
      end
      "col_y": begin
        for (int unsigned v = 0; v < t.ny; v++) begin
          for (int unsigned i = 0; i < t.nr; i++) begin
            t.set_y(v, i, hre(t, i, v % t.nt), him(t, i, v % t.nt));
          end
        end
      end
      default:  $fatal(1, "qr_stim: unknown kind %s", kind);
    endcase
    foreach (t.h[n]) t.h[n] = clip16(t.h[n]);
    foreach (t.y[n]) t.y[n] = clip16(t.y[n]);
  endfunction

  function qr_tile make(int unsigned nr, int unsigned nt, int unsigned modu, int unsigned ny,
                        string kind);
    qr_tile t;
    t = new(next_id, nr, nt, modu, ny);
    next_id++;
    fill(t, kind);
    t.err = ($urandom % 1000) < err_permille;
    t.hdr.group_last = !(($urandom % 1000) < rec_permille);
    return t;
  endfunction
endclass
