// qr_test_corner: corner inputs for every NR x NT and constellation up to MOD_MAX: a zero column
// at every column position, zero H, zero y, a zero row, rank-deficient H (one column an integer
// combination of others), two identical columns, columns, rows and y vectors at scales from 2^1
// to 2^15 codes (large and tiny dynamic range), tiny H and y (a few LSB), tiny H with large y,
// full-range codes, extreme codes only, all -32768, all +32767 and a single non-zero entry. Four
// rounds; the second and fourth with moderate stalls on both outputs and gaps on the input.
// Reach: every tile with a zero column must, by the specification ("Zero or rank-deficient
// column reaching vectoring"), have R[c][c] = 0 and all direction bits and coarse flags of column
// c's vectorings 0 in the model's result, and every rank-deficient or identical-column tile a
// diagonal R[d][d] of at most dep_lsb_max LSB at the last column d of its dependent set; the
// counts per NR x NT are printed and every size must have run each case (the engine's values are
// compared with the model's bit for bit by the scoreboard).
class qr_test_corner extends qr_test_base;
  string kinds[15];
  int unsigned dep_lsb_max;

  function new(virtual tb_qr_if vif, int unsigned mod_max);
    super.new(vif, mod_max);
    dep_lsb_max = 8;
    kinds = '{
        "zero_h",
        "zero_y",
        "zero_row",
        "rank_def",
        "ident_cols",
        "dyn_col",
        "dyn_row",
        "dyn_y",
        "tiny",
        "tiny_h",
        "full",
        "extreme",
        "min",
        "max",
        "single"
    };
  endfunction

  virtual task body();
    for (int unsigned round = 0; round < 4; round++) begin
      if (round % 2 == 0) begin
        full_rate();
      end else begin
        env.drv.gap_permille = 100;
        env.dmon.ready.set(700, 5, 30);
        env.rmon.ready.set(600, 5, 30);
      end
      for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
        for (int unsigned nt = 1; nt <= nr; nt++) begin
          for (int unsigned m = 0; m <= mod_max; m++) begin
            for (int unsigned c = 0; c < nt; c++) begin
              qr_tile t;
              t = stim.make(nr, nt, m, 1 + $urandom % Y_PER_TILE, "rand");
              for (int unsigned i = 0; i < nr; i++) t.set_h(i, c, 0, 0);
              t.kind = $sformatf("zero_col%0d", c);
              t.dep_col = int'(c);
              t.dep_zero = 1;
              send(t);
            end
            foreach (kinds[k]) send(stim.make(nr, nt, m, 1 + $urandom % Y_PER_TILE, kinds[k]));
          end
        end
      end
      if (round % 2 == 0) drain("corners at full rate");
      else drain("corners with stalls");
    end
    check_reach();
  endtask

  // Zero and dependent columns reached their vectorings, from the model's results of the tiles.
  function void check_reach();
    int unsigned n_zero[NR_MAX+1][NT_MAX+1];
    int unsigned n_zero_rec[NR_MAX+1][NT_MAX+1];
    int unsigned n_dep[NR_MAX+1][NT_MAX+1];
    int unsigned zero_pos[NR_MAX+1][NT_MAX+1];  // bit c: a zero column at position c was run
    int largest_dep;
    int unsigned n_bad;
    foreach (n_zero[a, b]) begin
      n_zero[a][b] = 0;
      n_zero_rec[a][b] = 0;
      n_dep[a][b] = 0;
      zero_pos[a][b] = 0;
    end
    largest_dep = 0;
    n_bad = 0;
    foreach (env.sb.done[k]) begin
      qr_tile t;
      int unsigned d;
      t = env.sb.done[k];
      if (t.dep_col < 0) continue;
      d = unsigned'(t.dep_col);
      if (t.dep_zero) begin
        n_zero[t.nr][t.nt]++;
        zero_pos[t.nr][t.nt] |= 1 << d;
        if (t.r_re(d, d) != 0) begin
          n_bad++;
          error($sformatf(
                "%s: zero column %0d, model R[%0d][%0d] = %0d", t.sprint(), d, d, d, t.r_re(d, d)));
        end
        if (t.has_rec()) begin
          n_zero_rec[t.nr][t.nt]++;
          if (t.rec_col_ones(d) != 0) begin
            n_bad++;
            error($sformatf(
                  "%s: zero column %0d, %0d record bits of its vectorings set",
                  t.sprint(),
                  d,
                  t.rec_col_ones(
                      d
                  )
                  ));
          end
        end
      end else begin
        int v;
        n_dep[t.nr][t.nt]++;
        v = t.r_re(d, d);
        if (v > largest_dep) largest_dep = v;
        if (v < 0 || v > int'(dep_lsb_max)) begin
          n_bad++;
          error($sformatf(
                "%s: dependent column %0d, model R[%0d][%0d] = %0d, above %0d LSB",
                t.sprint(),
                d,
                d,
                d,
                v,
                dep_lsb_max
                ));
        end
      end
    end
    for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
      for (int unsigned nt = 1; nt <= nr; nt++) begin
        $display("  reach %0dx%0d: %0d zero-column tiles (%0d with a record), %0d dependent", nr,
                 nt, n_zero[nr][nt], n_zero_rec[nr][nt], n_dep[nr][nt]);
        if (zero_pos[nr][nt] != (1 << nt) - 1 || n_zero_rec[nr][nt] == 0) begin
          error($sformatf(
                "%0dx%0d: zero columns at positions %b, %0d with a record",
                nr,
                nt,
                zero_pos[nr][nt],
                n_zero_rec[nr][nt]
                ));
        end
        if (nt > 1 && n_dep[nr][nt] == 0) error($sformatf("%0dx%0d: no dependent column", nr, nt));
      end
    end
    $display("  reach: largest diagonal at a dependent column %0d LSB (limit %0d), %0d bad",
             largest_dep, dep_lsb_max, n_bad);
  endfunction
endclass
