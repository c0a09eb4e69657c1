// wrdma_mem: byte memory behind the AXI4 subordinate. Every byte holds a pseudo-random initial
// value derived from its address and the seed until the unit writes it; written bytes are kept
// in an associative array (so every byte the unit ever wrote can be listed). Also allocates
// 4 KB pages for the tests' LLR areas and descriptor rings, each page used once.
class wrdma_mem;
  bit [7:0] data[bit [AXI_AW-1:0]];
  bit used_page[bit [27:0]];
  bit [31:0] salt;
  vtm_rng rng;

  function new(int unsigned seed);
    salt = 32'(seed) * 32'h9E37_79B9 + 32'h1234_5678;
    rng  = new(64'(seed) * 64'd17 + 64'd9);
  endfunction

  function bit [7:0] init_byte(bit [AXI_AW-1:0] a);
    bit [31:0] h;
    h = a[31:0] ^ {a[39:32], 24'h0} ^ salt;
    h = h ^ (h >> 16);
    h = h * 32'h7FEB_352D;
    h = h ^ (h >> 15);
    h = h * 32'h846C_A68B;
    h = h ^ (h >> 16);
    return h[7:0];
  endfunction

  function bit [7:0] read(bit [AXI_AW-1:0] a);
    if (data.exists(a)) return data[a];
    return init_byte(a);
  endfunction

  function void write(bit [AXI_AW-1:0] a, bit [7:0] v);
    data[a] = v;
  endfunction

  // npages consecutive unused pages (away from both ends of the 40-bit space); their address.
  function bit [AXI_AW-1:0] alloc_pages(int unsigned npages);
    bit [27:0] p;
    bit ok;
    forever begin
      p  = 28'(rng.range(4, 32'h0FFF_FFF0 - npages));
      ok = 1'b1;
      for (int unsigned i = 0; i <= npages; i++) if (used_page.exists(p + 28'(i))) ok = 1'b0;
      if (p > 0 && used_page.exists(p - 1)) ok = 1'b0;
      if (ok) break;
    end
    for (int unsigned i = 0; i < npages; i++) used_page[p+28'(i)] = 1'b1;
    return {p, 12'h000};
  endfunction
endclass
