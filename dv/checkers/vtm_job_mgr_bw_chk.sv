// vtm_job_mgr_bw_chk: assertions for vtm_jm_bw_bucket (the job manager's token bucket of one
//   ring), bound into every instance (bind below).
// Function: the level is never above BURST and never negative (the sum that becomes the next
//   level, charges included); a tile or descriptor read of a regulated ring is taken only when
//   its registered eligibility says so (a throttled ring is never granted); a ring's tile takes
//   are at least three cycles apart (the stale-eligibility argument of the bucket relies on it).
//   A shadow bucket kept from the register map's rule (RATE / 2^16 beats per cycle up to BURST,
//   each item's cost subtracted in the cycle it is taken) is never negative after a charge, and
//   the bucket's tokens (level plus the pending fraction carry minus the charges not yet
//   subtracted) are never above the shadow and never more than two cycles' refill and two beats
//   below it: no token is created, and none is lost beyond the documented delays.
module vtm_job_mgr_bw_chk
  import vtm_pkg::*;
#(
    parameter int unsigned DESC_COST = 4
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         en_q,
    input logic        [ BW_RATE_W-1:0] rate_q,
    input logic        [BW_BURST_W-1:0] cfg_burst_i,
    input logic        [BW_BURST_W-1:0] int_q,
    input logic        [ BW_FRAC_W-1:0] frac_q,
    input logic                         carry_q,
    input logic signed [BW_BURST_W+1:0] int_sum,
    input logic        [ BW_COST_W-1:0] pend_tile_q,
    input logic                         pend_desc_q,
    input logic        [ BW_COST_W-1:0] tile_cost,
    input logic                         tile_take_i,
    input logic                         desc_take_i,
    input logic                         tile_elig_q,
    input logic                         desc_elig_q
);

  localparam longint One = longint'(1) << BW_FRAC_W;

  longint sh_q;  // shadow level, in units of 2^-BW_FRAC_W beats
  longint sh_next;
  longint charge;
  longint tokens;
  logic take_d1_q;
  logic [BW_BURST_W-1:0] burst_q;  // the BURST register of the previous cycle: the level's cap
  logic take_d2_q;

  always_comb begin
    charge = 0;
    if (en_q && tile_take_i) charge += longint'(tile_cost) * One;
    if (en_q && desc_take_i) charge += longint'(DESC_COST) * One;
    if (!en_q) begin
      sh_next = longint'(cfg_burst_i) * One;
    end else begin
      sh_next = sh_q + longint'(rate_q);
      if (sh_next > longint'(cfg_burst_i) * One) sh_next = longint'(cfg_burst_i) * One;
      sh_next -= charge;
    end
    tokens = longint'(int_q) * One + longint'(frac_q) + longint'(carry_q) * One -
        longint'(pend_tile_q) * One - (pend_desc_q ? longint'(DESC_COST) * One : 0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_q      <= longint'(BW_BURST_RESET) * One;
      burst_q   <= BW_BURST_W'(BW_BURST_RESET);
      take_d1_q <= 1'b0;
      take_d2_q <= 1'b0;
    end else begin
      sh_q      <= sh_next;
      burst_q   <= cfg_burst_i;
      take_d1_q <= tile_take_i;
      take_d2_q <= take_d1_q;
    end
  end

  a_level_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {int_q, frac_q} <= {burst_q, {BW_FRAC_W{1'b0}}})
  else $error("%m: level %0d.%0d above the burst %0d", int_q, frac_q, burst_q);

  a_never_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_q || (int_sum >= 0))
  else $error("%m: the level goes negative (%0d)", int_sum);

  a_tile_elig :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(en_q && tile_take_i) || tile_elig_q)
  else $error("%m: a tile of a throttled ring was taken");

  a_desc_elig :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(en_q && desc_take_i) || desc_elig_q)
  else $error("%m: a descriptor read of a throttled ring was taken");

  a_tile_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tile_take_i && (take_d1_q || take_d2_q)))
  else $error("%m: two tile takes of one ring less than three cycles apart");

  a_shadow_never_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sh_next >= 0)
  else $error("%m: the specification's bucket goes negative (%0d / 2^16 beats)", sh_next);

  a_no_token_created :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_q || (tokens <= sh_q))
  else $error("%m: %0d tokens above the specification's level %0d (2^-16 beats)", tokens, sh_q);

  a_no_token_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !en_q || (sh_q - tokens <= 2 * longint'(rate_q) + 2 * One))
  else
    $error(
        "%m: %0d tokens, %0d below the specification's level %0d (2^-16 beats)",
        tokens,
        sh_q - tokens,
        sh_q
    );

endmodule

bind vtm_jm_bw_bucket vtm_job_mgr_bw_chk #(
    .DESC_COST(DescCost)
) u_vtm_job_mgr_bw_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .en_q       (en_q),
    .rate_q     (rate_q),
    .cfg_burst_i(cfg_burst_i),
    .int_q      (int_q),
    .frac_q     (frac_q),
    .carry_q    (carry_q),
    .int_sum    (int_sum),
    .pend_tile_q(pend_tile_q),
    .pend_desc_q(pend_desc_q),
    .tile_cost  (tile_cost),
    .tile_take_i(tile_take_i),
    .desc_take_i(desc_take_i),
    .tile_elig_q(tile_elig_q),
    .desc_elig_q(desc_elig_q)
);
