// vtm_rng: seeded pseudo-random source (xorshift64*) for payloads and channel timing, so that
// every component draws from its own reproducible sequence independent of thread order.
class vtm_rng;
  local bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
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

  // Uniform in (0, 1).
  function real uniform();
    return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  // Standard normal (Box-Muller).
  function real gauss();
    real u1;
    real u2;
    u1 = uniform();
    u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction
endclass
