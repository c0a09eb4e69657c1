// tb_jm_bucket_model: reference models of one ring's token bucket (vtm_jm_bw_bucket), written
//   from the register map (doc/registers.rst, ring registers BW_RATE, BW_BURST, BW_LEVEL and
//   "Bandwidth regulation", with its "Timing" rule) and the bucket's section of
//   doc/units/vtm_job_mgr.rst; figures typed in from there, no definition of the RTL used.
// Function: two models stepped once per core cycle with the inputs of the cycle.
//   - The timed model gives every output of the next cycle: EN and RATE act one cycle after
//     they reach the inputs, BURST in the same cycle; while EN is 0 the level is BURST and every
//     item may go; while EN is 1 the level of cycle t + 1 is the level of t plus RATE / 65536,
//     minus the charges of the takes of cycle t - 1, capped at BURST (where the fraction is
//     dropped; the cap applies when the new level, this refill's fraction included, reaches
//     BURST), the fraction's carry into the whole beats one cycle after the refill that makes
//     it; a tile offered in cycle t (and not taken in t) may go in t + 1 when the level of t
//     (its whole beats minus the charges of t - 1, which BW_LEVEL does not hold yet) is at
//     least its cost, a descriptor read when the whole beats of BW_LEVEL are at least its cost
//     plus the largest tile cost (not in the cycle after its own take; the margin covers a
//     tile's charge not yet in the level); throttled in t + 1 when EN is 1 and such an item is
//     offered in t and may not go; a level that would go below 0 is flagged (held at 0); a
//     tile's first offered cycle is
//     a waiting one; reset: EN 0, level BW_BURST's reset value (64 beats).
//   - The ideal bucket of the register map's first rules, without the timing: it gains RATE
//     each cycle up to BURST and loses the cost of an item in the cycle it is taken. The
//     testbench checks that it never goes below zero at a take (no item without its tokens),
//     that the design's level, with the charge not yet in it, stays within two beats of it (no
//     token lost or counted twice), and that an item it can pay for is not held.
// Included in tb_jm_bucket (module scope: AXI_DW).
class tb_jm_bucket_model;
  localparam longint One = 64'sd65536;  // one beat in Q16.16
  localparam int unsigned BurstReset = 64;
  // Register map: a descriptor read costs 64 / B beats; the largest tile cost is 23 beats in
  // the macro-cell configuration (16-byte beats) and 39 in the test chip (8-byte beats).
  localparam int DescCost = 64 / (AXI_DW / 8);
  localparam int unsigned TileMax = (AXI_DW == 128) ? 23 : 39;
  localparam int unsigned DescThr = DescCost + TileMax;

  // Timed model state.
  bit en_q;
  int unsigned rate_q;
  int unsigned lvl_int;
  int unsigned lvl_frac;
  bit carry_q;
  int unsigned pend_tile;  // charge of the tile taken in the last cycle (0: none)
  bit pend_desc;
  bit tile_known;  // the offered tile was offered (and not taken) in the last cycle
  bit tile_elig;
  bit desc_elig;
  bit throttled;
  // Ideal bucket, Q16.16 (signed, to see a negative level).
  longint ideal;
  // Coverage.
  int unsigned n_tiles, n_descs, n_throttled, n_capped, n_refill_carry;
  int unsigned n_negative;  // cycles in which the charges would take the level below 0

  function new();
    reset();
  endfunction

  function void reset();
    en_q = 0;
    rate_q = 0;
    lvl_int = BurstReset;
    lvl_frac = 0;
    carry_q = 0;
    pend_tile = 0;
    pend_desc = 0;
    tile_known = 0;
    tile_elig = 0;
    desc_elig = 0;
    throttled = 0;
    ideal = BurstReset * One;
  endfunction

  // Outputs of this cycle.
  function bit [31:0] level();
    return {lvl_int[15:0], lvl_frac[15:0]};
  endfunction
  function bit tile_ok();
    return !en_q || tile_elig;
  endfunction
  function bit tile_wait(bit tile_valid);
    return en_q && tile_valid && !tile_known;
  endfunction
  function bit desc_ok();
    return !en_q || desc_elig;
  endfunction

  // One cycle with its inputs; the state becomes that of the next cycle.
  function void step(bit cfg_en, int unsigned cfg_rate, int unsigned cfg_burst, bit tile_valid,
                     int unsigned tile_cost, bit tile_take, bit desc_req, bit desc_take);
    longint sum;
    longint avail;
    int unsigned fsum;
    bit tile_open, desc_open;
    // Ideal bucket: refill up to BURST, the takes of this cycle charged now.
    if (!en_q) begin
      ideal = longint'(cfg_burst) * One;
    end else begin
      ideal = ideal + longint'(rate_q);
      if (ideal > longint'(cfg_burst) * One) ideal = longint'(cfg_burst) * One;
      if (tile_take) ideal -= tile_cost * One;
      if (desc_take) ideal -= DescCost * One;
    end
    // Eligibility and throttled, from this cycle's level. A tile: the level in the register
    // map's sense, the whole beats with the charges of the last cycle's takes subtracted
    // (BW_LEVEL does not hold them yet; a descriptor read taken in the last cycle is charged).
    // A descriptor read: the whole beats of BW_LEVEL against its cost plus the largest tile
    // cost, whose margin covers a tile charge not yet in the level (unit page).
    avail = longint'(lvl_int) - longint'(pend_tile) - (pend_desc ? longint'(DescCost) : 0);
    tile_open = tile_valid && !tile_take;
    desc_open = desc_req && !desc_take && !pend_desc;
    tile_known = tile_open;
    tile_elig = tile_open && avail >= longint'(tile_cost);
    desc_elig = desc_open && lvl_int >= DescThr;
    throttled = en_q && ((tile_open && !tile_elig) || (desc_open && !desc_elig));
    if (throttled) n_throttled++;
    // Level.
    fsum = lvl_frac + (cfg_rate_frac(rate_q));
    sum = longint'(lvl_int) + longint'(carry_q) + longint'(rate_q >> 16) - longint'(pend_tile) -
        (pend_desc ? longint'(DescCost) : 0);
    if (en_q && sum < 0) begin
      // The register map's level never goes negative: flagged, and held at 0.
      n_negative++;
      sum = 0;
    end
    // The cap applies to the whole new level, the fraction's carry of this refill included
    // (register map: the level gains RATE up to BURST; the cap drops the tokens above it).
    if (!en_q || sum + (fsum >= 65536 ? 1 : 0) >= longint'(cfg_burst)) begin
      if (en_q) n_capped++;
      lvl_int  = cfg_burst;
      lvl_frac = 0;
      carry_q  = 0;
    end else begin
      lvl_int  = int'(sum);
      lvl_frac = fsum % 65536;
      carry_q  = fsum >= 65536;
      if (carry_q) n_refill_carry++;
    end
    pend_tile = (tile_take && en_q) ? tile_cost : 0;
    pend_desc = desc_take && en_q;
    if (tile_take) n_tiles++;
    if (desc_take) n_descs++;
    // Configuration, registered once.
    en_q   = cfg_en;
    rate_q = cfg_rate;
  endfunction

  function int unsigned cfg_rate_frac(int unsigned r);
    return r % 65536;
  endfunction

  // Charge of the last cycle's takes, not yet in the design's level (Q16.16).
  function longint pending();
    return (longint'(pend_tile) + (pend_desc ? DescCost : 0)) * One;
  endfunction
endclass
