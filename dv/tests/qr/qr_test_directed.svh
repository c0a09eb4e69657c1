// qr_test_directed: directed tiles for every NR x NT (1 <= NT <= NR <= 4), every constellation
// up to MOD_MAX and 1 .. 4 y vectors: identity and negated identity, diagonal, upper
// triangular, a single non-zero entry, unit and column y vectors, real-only and imaginary-only
// samples, negative real H (coarse rotation in every Im pass), all codes -32768, all +32767,
// zero H; then every size with every y count on random data. Input at full rate, outputs always
// ready; error flag and direction-record emission random per tile.
class qr_test_directed extends qr_test_base;
  string kinds[13];

  function new(virtual tb_qr_if vif, int unsigned mod_max);
    super.new(vif, mod_max);
    kinds = '{
        "identity",
        "neg_identity",
        "diag",
        "upper",
        "single",
        "unit_y",
        "col_y",
        "real",
        "imag",
        "neg_real",
        "min",
        "max",
        "zero_h"
    };
  endfunction

  virtual task body();
    int unsigned n;
    full_rate();
    n = 0;
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        for (int unsigned m = 0; m <= mod_max; m++) begin
          foreach (kinds[k]) begin
            send(stim.make(nr, nt, m, 1 + n % Y_PER_TILE, kinds[k]));
            n++;
          end
          for (int unsigned ny = 1; ny <= Y_PER_TILE; ny++) send(stim.make(nr, nt, m, ny, "rand"));
        end
      end
    end
    drain("directed");
  endtask
endclass
