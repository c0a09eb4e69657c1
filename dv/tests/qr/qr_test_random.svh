// qr_test_random: random H and y, back to back at full rate (input valid in every cycle,
// outputs always ready). Four rounds over every NR x NT, constellation up to MOD_MAX and y
// count with uniform H within +-2.0 and y within +-8.0, then tiles of random sizes of the kinds
// rand, small, gauss and full changing size, constellation and y count from tile to tile.
class qr_test_random extends qr_test_base;
  string kinds[4];

  function new(virtual tb_qr_if vif, int unsigned mod_max);
    super.new(vif, mod_max);
    kinds = '{"rand", "small", "gauss", "full"};
  endfunction

  virtual task body();
    full_rate();
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned nr = 1; nr <= NR_MAX; nr++) begin
        for (int unsigned nt = 1; nt <= nr; nt++) begin
          for (int unsigned m = 0; m <= mod_max; m++) begin
            for (int unsigned ny = 1; ny <= Y_PER_TILE; ny++) begin
              send(stim.make(nr, nt, m, ny, "rand"));
            end
          end
        end
      end
    end
    drain("sizes");
    for (int unsigned k = 0; k < 5000; k++) begin
      int unsigned pick;
      pick = $urandom % 4;
      send(random_tile(kinds[pick]));
    end
    drain("mixed");
  endtask
endclass
