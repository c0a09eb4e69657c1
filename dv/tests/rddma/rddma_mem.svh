// rddma_mem: the memory behind the AXI subordinate, over the whole 40-bit address space.
// Function: every 32-bit word has a fixed pseudo-random value, a hash of its word address and
//   the seed (so nothing needs to be written before a read); a beat of L lanes at a beat-aligned
//   address A holds the words at A, A + 4, ... in lanes 0, 1, ... (little endian, lane j in bits
//   32j+31:32j). Each beat address also has a fixed response: SLVERR or DECERR where the beat
//   lies in a failing 512-byte region (err_region_pm per mille of the regions) or is a failing
//   beat of its own (err_beat_pm), else EXOKAY (exokay_pm of the good beats) or OKAY.
class rddma_mem;
  local bit [63:0] salt;
  int unsigned bb;
  int unsigned lanes;
  int unsigned err_beat_pm;
  int unsigned err_region_pm;
  int unsigned exokay_pm;

  function new(int unsigned seed, int unsigned bb);
    salt = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h6A09_E667_F3BC_C908;
    this.bb = bb;
    lanes = bb / 4;
    err_beat_pm = 0;
    err_region_pm = 0;
    exokay_pm = 0;
  endfunction

  // splitmix64 finaliser
  static function bit [63:0] mix(bit [63:0] x);
    x ^= x >> 30;
    x *= 64'hBF58_476D_1CE4_E5B9;
    x ^= x >> 27;
    x *= 64'h94D0_49BB_1331_11EB;
    x ^= x >> 31;
    return x;
  endfunction

  function bit [31:0] word(bit [AXI_AW-1:0] addr);
    bit [63:0] h;
    h = mix(64'(addr >> 2) ^ salt);
    return h[47:16];
  endfunction

  // Beat at a beat-aligned address (upper lanes of a narrow bus are 0).
  function bit [AXI_DW_MAX-1:0] beat(bit [AXI_AW-1:0] addr);
    bit [AXI_DW_MAX-1:0] d;
    d = '0;
    for (int unsigned j = 0; j < lanes; j++) begin
      d[32*j+:32] = word(AXI_AW'(addr + AXI_AW'(4 * j)));
    end
    return d;
  endfunction

  function bit [1:0] resp(bit [AXI_AW-1:0] addr);
    bit [63:0] hr;
    bit [63:0] hb;
    hr = mix(64'(addr >> 9) ^ salt ^ 64'h5555_0000_AAAA);
    hb = mix(64'(addr / AXI_AW'(bb)) ^ salt ^ 64'h1234_5678_0000);
    if (((hr >> 20) % 1000) < 64'(err_region_pm) || ((hb >> 20) % 1000) < 64'(err_beat_pm)) begin
      return hb[3] ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    end
    if (((hb >> 40) % 1000) < 64'(exokay_pm)) return AXI_RESP_EXOKAY;
    return AXI_RESP_OKAY;
  endfunction
endclass
