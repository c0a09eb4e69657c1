// vtm_mimo_gen: stand-in for the channel estimator and the FFT: Rayleigh channel matrices,
// random constellation symbols with the bit mapping of 3GPP TS 38.211, section 5.1 (as the
// chapter "Memory formats" restates it), and complex white Gaussian noise at a chosen SNR.
// Samples are quantised to Q4.11 with rounding and saturation.
class vtm_mimo_gen;
  vtm_rng rng;

  function new(bit [63:0] seed);
    rng = new(seed);
  endfunction

  static function int unsigned mbits(int unsigned modu);
    return 2 * (modu + 1);
  endfunction

  // 1 / sqrt of the mean energy of the odd-integer grid: 2, 10, 42, 170.
  static function real norm(int unsigned modu);
    case (modu)
      0: return 1.0 / $sqrt(2.0);
      1: return 1.0 / $sqrt(10.0);
      2: return 1.0 / $sqrt(42.0);
      default: return 1.0 / $sqrt(170.0);
    endcase
  endfunction

  // One axis of the mapping from its m/2 bits a[0] (sign) .. a[n-1]: an odd integer.
  static function int axis(int unsigned n, bit [3:0] a);
    int t;
    t = 1;
    for (int i = int'(n) - 1; i >= 1; i--) t = (1 << (int'(n) - i)) - (a[i] ? -1 : 1) * t;
    return (a[0] ? -1 : 1) * t;
  endfunction

  // Symbol of bits b[0] .. b[m-1]: even-numbered bits set the real part, odd the imaginary.
  static function void map(int unsigned modu, bit [7:0] b, output real re, output real im);
    bit [3:0] ar;
    bit [3:0] ai;
    int unsigned n;
    n  = mbits(modu) / 2;
    ar = '0;
    ai = '0;
    for (int unsigned i = 0; i < n; i++) begin
      ar[i] = b[2*i];
      ai[i] = b[2*i+1];
    end
    re = real'(axis(n, ar)) * norm(modu);
    im = real'(axis(n, ai)) * norm(modu);
  endfunction

  static function bit [15:0] q411(real x);
    real s;
    longint v;
    s = x * 2048.0;
    v = (s >= 0.0) ? longint'(s + 0.5) : -longint'(-s + 0.5);
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return 16'(v);
  endfunction

  static function bit [31:0] sample (real re, real im);
    return {q411(im), q411(re)};
  endfunction

  static function real code_re(bit [31:0] s);
    return real'($signed(s[15:0])) / 2048.0;
  endfunction

  static function real code_im(bit [31:0] s);
    return real'($signed(s[31:16])) / 2048.0;
  endfunction

  // Rayleigh entry CN(0, 1).
  function bit [31:0] rayleigh();
    return sample (rng.gauss() * $sqrt(0.5), rng.gauss() * $sqrt(0.5));
  endfunction

  function bit [7:0] rand_bits(int unsigned modu);
    return 8'(rng.next()) & ((8'h1 << mbits(modu)) - 8'h1);
  endfunction

  // y = H x + n for one vector. h: nr x nt samples row-major; x_bits per layer; snr_db per
  // receive antenna (signal power nt, noise power nt / 10^(snr/10)).
  function void receive(int unsigned nr, int unsigned nt, int unsigned modu,
                        const ref bit [31:0] h[], input int unsigned h_off,
                        const ref bit [7:0] x_bits[], input int unsigned x_off, input real snr_db,
                        ref bit [31:0] y[], input int unsigned y_off);
    real xr [NT_MAX];
    real xi [NT_MAX];
    real sr;
    real si;
    real n0;
    n0 = real'(nt) / $pow(10.0, snr_db / 10.0);
    for (int unsigned j = 0; j < nt; j++) map(modu, x_bits[x_off+j], xr[j], xi[j]);
    for (int unsigned i = 0; i < nr; i++) begin
      sr = 0.0;
      si = 0.0;
      for (int unsigned j = 0; j < nt; j++) begin
        sr += code_re(h[h_off+i*nt+j]) * xr[j] - code_im(h[h_off+i*nt+j]) * xi[j];
        si += code_re(h[h_off+i*nt+j]) * xi[j] + code_im(h[h_off+i*nt+j]) * xr[j];
      end
      sr += rng.gauss() * $sqrt(n0 / 2.0);
      si += rng.gauss() * $sqrt(n0 / 2.0);
      y[y_off+i] = sample (sr, si);
    end
  endfunction
endclass
