// rep_stim: makes groups. H and y are Q4.11 codes (16-bit two's complement, 2^11 = 1.0); every
// code is legal. Kinds:
//   rand      H parts within +-2.0, y parts within +-8.0
//   small     H within +-0.5, y within +-2.0
//   full      H and y anywhere in the 16-bit range (z saturates)
//   tiny      H and y within +-3 LSB
//   zero_h    H all zero;  zero_col: one column zero;  zero_row: one row zero
//   rank_def  one column an integer combination of two others (of one for NT = 2; a zero
//             column for NT = 1)
//   ident     two identical columns (NT >= 2)
//   neg_real  Re H negative, Im H zero (every Im pass of the first column takes the coarse
//             rotation)
//   extreme   every part of H and y +32767 or -32768
//   y_mix     H as rand; y vectors in turn zero, unit vectors, full range, tiny, within +-8.0
class rep_stim;
  int unsigned next_id;
  int unsigned err_permille;  // TILE_Y tiles with the error flag set
  string kinds[13];

  function new();
    next_id = 0;
    err_permille = 100;
    kinds = '{
        "rand",
        "small",
        "full",
        "tiny",
        "zero_h",
        "zero_col",
        "zero_row",
        "rank_def",
        "ident",
        "neg_real",
        "extreme",
        "y_mix",
        "rand"
    };
  endfunction

  function int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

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

  function string rand_kind();
    return kinds[$urandom%13];
  endfunction

  function void fill_h(rep_group t, int m);
    for (int unsigned i = 0; i < t.nr; i++) begin
      for (int unsigned k = 0; k < t.nt; k++) t.set_h(i, k, code(m), code(m));
    end
  endfunction

  function void fill_y(rep_group t, int m);
    for (int unsigned v = 0; v < t.g; v++) begin
      for (int unsigned i = 0; i < t.nr; i++) t.set_y(v, i, code(m), code(m));
    end
  endfunction

  function int hre(rep_group t, int unsigned i, int unsigned k);
    return t.h[2*(i*t.nt+k)];
  endfunction

  function int him(rep_group t, int unsigned i, int unsigned k);
    return t.h[2*(i*t.nt+k)+1];
  endfunction

  function void fill(rep_group t, string kind);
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
      "tiny": begin
        fill_h(t, 3);
        fill_y(t, 3);
      end
      "zero_h": fill_h(t, 0);
      "zero_col": begin
        a = $urandom % t.nt;
        for (int unsigned i = 0; i < t.nr; i++) t.set_h(i, a, 0, 0);
      end
      "zero_row": begin
        a = $urandom % t.nr;
        for (int unsigned k = 0; k < t.nt; k++) t.set_h(a, k, 0, 0);
      end
      "rank_def": begin
        fill_h(t, 1024);
        if (t.nt == 1) begin
          for (int unsigned i = 0; i < t.nr; i++) t.set_h(i, 0, 0, 0);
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
        end
      end
      "ident": begin
        if (t.nt > 1) begin
          a = $urandom % t.nt;
          b = (a + 1 + $urandom % (t.nt - 1)) % t.nt;
          for (int unsigned i = 0; i < t.nr; i++) t.set_h(i, b, hre(t, i, a), him(t, i, a));
        end
      end
      "neg_real": begin
        for (int unsigned i = 0; i < t.nr; i++) begin
          for (int unsigned k = 0; k < t.nt; k++) t.set_h(i, k, -urange(1, 4096), 0);
        end
      end
      "extreme": begin
        for (int n = 0; n < int'(2 * t.nr * t.nt); n++) t.h[n] = ($urandom % 2) ? 32767 : -32768;
        foreach (t.y[n]) t.y[n] = ($urandom % 2) ? 32767 : -32768;
      end
      "y_mix": begin
        for (int unsigned v = 0; v < t.g; v++) begin
          for (int unsigned i = 0; i < t.nr; i++) begin
            case (v % 5)
              0: t.set_y(v, i, 0, 0);
              1: t.set_y(v, i, (i == (v / 5) % t.nr) ? 2048 : 0, 0);
              2: t.set_y(v, i, code(32768), code(32768));
              3: t.set_y(v, i, code(3), code(3));
              default: t.set_y(v, i, code(16384), code(16384));
            endcase
          end
        end
      end
      default:  $fatal(1, "rep_stim: unknown kind %s", kind);
    endcase
    foreach (t.h[n]) t.h[n] = clip16(t.h[n]);
    foreach (t.y[n]) t.y[n] = clip16(t.y[n]);
  endfunction

  function rep_group make(int unsigned nr, int unsigned nt, int unsigned modu, int unsigned g,
                          string kind);
    rep_group t;
    t = new(next_id, nr, nt, modu, g);
    next_id++;
    fill(t, kind);
    t.predict(err_permille);
    return t;
  endfunction
endclass
