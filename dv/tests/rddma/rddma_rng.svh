// rddma_rng: seeded pseudo-random source (xorshift64*), one per testbench component, so that
// each component draws its own reproducible sequence for a given seed.
class rddma_rng;
  local bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'hD1B5_4A32_D192_ED03;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Uniform integer in lo .. hi.
  function int unsigned range(int unsigned lo, int unsigned hi);
    bit [63:0] span;
    if (hi <= lo) return lo;
    span = 64'(hi - lo) + 64'd1;
    return lo + int'((next() >> 16) % span);
  endfunction

  // True with probability p percent.
  function bit pct(int unsigned p);
    return range(0, 99) < p;
  endfunction

  // True with probability p per mille.
  function bit permille(int unsigned p);
    return range(0, 999) < p;
  endfunction
endclass
