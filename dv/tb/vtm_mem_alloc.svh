// vtm_mem_alloc: places rings, inputs and LLR areas in the 40-bit address space without overlap.
// Inputs and outputs live in separate windows above 4 GB (so that the descriptor's BASE_HI
// fields are exercised); every region is followed by a random guard gap that the block must not
// touch. A region can be placed at a chosen offset within a bus beat and across a 4 KB boundary.
class vtm_mem_alloc;
  vtm_rng rng;
  vtm_addr_t next_in;
  vtm_addr_t next_out;
  vtm_addr_t next_ring;

  function new(bit [63:0] seed);
    rng = new(seed);
    reset();
  endfunction

  function void reset();
    next_in   = 40'h01_2000_0000;
    next_out  = 40'h03_4000_0000;
    next_ring = 40'h00_8000_0000;
  endfunction

  // Region of nbytes at addr % align == offset, after *next; with cross4k it straddles the next
  // 4 KB boundary (when nbytes is at least 8).
  function vtm_addr_t place(ref vtm_addr_t next, input int unsigned nbytes,
                            input int unsigned align, input int unsigned offset, input bit cross4k);
    vtm_addr_t a;
    vtm_addr_t al;
    al = vtm_addr_t'(align);
    a  = ((next + al - 1) & ~(al - 1)) + vtm_addr_t'(offset);
    if (cross4k && nbytes >= 8) begin
      a = ((next + 40'hFFF) & ~40'hFFF) + 40'h1000;
      a = a - ((vtm_addr_t'(nbytes / 2) + al - 1) & ~(al - 1)) + vtm_addr_t'(offset);
      if (a < next) a += 40'h1000;
    end
    next = a + vtm_addr_t'(nbytes) + vtm_addr_t'(4 * rng.range(16, 96));
    return a;
  endfunction

  function vtm_addr_t alloc_in(int unsigned nbytes, int unsigned align, int unsigned offset,
                               bit cross4k = 0);
    return place(next_in, nbytes, align, offset, cross4k);
  endfunction

  function vtm_addr_t alloc_out(int unsigned nbytes, int unsigned align, int unsigned offset,
                                bit cross4k = 0);
    return place(next_out, nbytes, align, offset, cross4k);
  endfunction

  // Ring of size descriptors, 64-byte aligned.
  function vtm_addr_t alloc_ring(int unsigned size);
    return place(next_ring, 64 * size, 64, 0, 0);
  endfunction
endclass
