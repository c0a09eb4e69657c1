// vtm_job_mgr_disp_chk: progress bound of the job manager's tile dispatcher (vtm_tile_disp),
//   bound into every instance (bind below).
// Function: per ring, the number of tiles of other rings taken on an engine that the ring's
//   offered tile could use (a TILE_Y tile: its group's engine; a TILE_H tile opening a group:
//   an engine with a free record entry in that cycle; a single-tile group: any engine) while
//   the tile waits with its tokens (or with its tokens being checked) is at most BOUND, the
//   weighted round-robin's wait bound for a ring that keeps requesting, (NUM_RINGS - 1) *
//   (2^WEIGHT_W - 1) (descriptor chapter, "Weighted round-robin": rings with tiles left request;
//   the dispatcher keeps the request of a tile that waits only for a slot). The count restarts
//   when the ring's tile is taken, when the ring has no tile left, while it is throttled and
//   while its offered tile waits for a record entry (a TILE_H tile that opens a group while no
//   engine has a free record entry: the ring leaves its turn then, and the unit's contract
//   excludes these waits from the bound), so the waits for a slot between two record waits
//   are bounded, not their sum across them.
// Trace: +JM_DISP_TRACE=<ring> prints, for that ring, one line per taken tile of another ring
//   while the ring's tile waits (its head tile: kind, context, group_last, group engine; the
//   free slots and record entries per engine; whether the ring's tile could go, whether the
//   round-robin pointer was at the ring (its turn) and the taking ring and engine).
module vtm_job_mgr_disp_chk
  import vtm_pkg::*;
  import vtm_jm_pkg::*;
#(
    parameter  int unsigned NUM_RINGS = 8,
    parameter  int unsigned NUM_QR    = 2,
    parameter  int unsigned SLOTS     = 2,
    localparam int          EngIdxW   = (NUM_QR > 1) ? $clog2(NUM_QR) : 1
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic         [NUM_RINGS-1:0]              tile_req_i,
    input logic         [NUM_RINGS-1:0]              tile_valid_i,
    input vtm_jm_tile_t [NUM_RINGS-1:0]              tile_i,
    input logic         [NUM_RINGS-1:0]              tile_bw_ok_i,
    input logic         [NUM_RINGS-1:0]              tile_bw_wait_i,
    input logic         [NUM_RINGS-1:0]              tile_take_o,
    input logic                                      take,
    input logic         [  EngIdxW-1:0]              eng_idx,
    input logic         [   NUM_QR-1:0][  SLOTS-1:0] slot_free_q,
    input logic         [   NUM_QR-1:0]              rec_avail,
    input logic         [CTX_LIMIT-1:0][EngIdxW-1:0] grp_eng,
    input logic         [NUM_RINGS-1:0]              ring_ok,
    input logic         [NUM_RINGS-1:0]              ring_req,
    input logic         [NUM_RINGS-1:0]              prio_mask_q
);

  localparam int unsigned BOUND = (NUM_RINGS - 1) * ((1 << WEIGHT_W) - 1);

  int unsigned cnt_q[NUM_RINGS];
  logic [NUM_RINGS-1:0] pend;
  logic [NUM_RINGS-1:0][NUM_QR-1:0] usable;
  logic [NUM_RINGS-1:0] rec_wait;
  logic [NUM_RINGS-1:0] turn;
  int trace_ring;
  longint unsigned cyc_q;

  initial begin
    trace_ring = -1;
    if (!$value$plusargs("JM_DISP_TRACE=%d", trace_ring)) trace_ring = -1;
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      pend[r] = tile_req_i[r] & tile_valid_i[r] & (tile_bw_ok_i[r] | tile_bw_wait_i[r]);
      if (tile_i[r].hdr.kind == TILE_Y) begin
        usable[r] = '0;
        usable[r][grp_eng[tile_i[r].hdr.ctx]] = 1'b1;
      end else if (tile_i[r].hdr.group_last) begin
        usable[r] = '1;
      end else begin
        usable[r] = rec_avail;
      end
      // The offered tile opens a group and no engine has a free record entry.
      rec_wait[r] = tile_valid_i[r] & (tile_i[r].hdr.kind == TILE_H) & ~tile_i[r].hdr.group_last &
          (rec_avail == '0);
    end
  end

  // The ring the round-robin pointer reaches first among the rings with tiles left.
  always_comb begin
    logic [NUM_RINGS-1:0] m;
    logic [NUM_RINGS-1:0] p;
    m = tile_req_i & prio_mask_q;
    p = (m != '0) ? m : tile_req_i;
    turn = p & (~p + 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < NUM_RINGS; r++) cnt_q[r] <= 0;
      cyc_q <= 0;
    end else begin
      cyc_q <= cyc_q + 1;
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        if (tile_take_o[r] || !tile_req_i[r] || rec_wait[r] ||
            (tile_valid_i[r] && !tile_bw_ok_i[r] && !tile_bw_wait_i[r])) begin
          cnt_q[r] <= 0;
        end else if (take && pend[r] && usable[r][eng_idx]) begin
          cnt_q[r] <= cnt_q[r] + 1;
        end
      end
    end
  end

  // Trace of one ring: per 5,000 cycles, its cycles with tiles left, with a tile offered, with
  // its tokens (or being checked), throttled, and its takes.
  longint unsigned st_req, st_val, st_pend, st_thr, st_take;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_req  <= 0;
      st_val  <= 0;
      st_pend <= 0;
      st_thr  <= 0;
      st_take <= 0;
    end else if (trace_ring >= 0 && trace_ring < int'(NUM_RINGS)) begin
      st_req <= st_req + longint'(tile_req_i[trace_ring]);
      st_val <= st_val + longint'(tile_req_i[trace_ring] & tile_valid_i[trace_ring]);
      st_pend <= st_pend + longint'(pend[trace_ring]);
      st_thr  <= st_thr + longint'(tile_req_i[trace_ring] & tile_valid_i[trace_ring] &
                                   ~tile_bw_ok_i[trace_ring] & ~tile_bw_wait_i[trace_ring]);
      st_take <= st_take + longint'(tile_take_o[trace_ring]);
      if (cyc_q % 5000 == 4999) begin
        $display("%s", $sformatf(
                           {"jm-disp-trace cyc %0d ring %0d summary req %0d offered %0d pend %0d ",
                            "throttled %0d taken %0d"}, cyc_q, trace_ring, st_req, st_val, st_pend,
                             st_thr, st_take));
      end
    end
  end

  // Trace of one ring.
  always_ff @(posedge clk_i) begin
    if (rst_ni && trace_ring >= 0 && trace_ring < int'(NUM_RINGS)) begin
      if (take && pend[trace_ring] && !tile_take_o[trace_ring]) begin
        $display(
            "%s",
            $sformatf(
                {"jm-disp-trace cyc %0d ring %0d kind %s ctx %0d last %0d geng %0d ok %0d ",
                 "bwok %0d bwwait %0d req %0d turn %0d free %b rec %b taker %0d eng %0d cnt %0d"},
                  cyc_q, trace_ring, (tile_i[trace_ring].hdr.kind == TILE_Y) ? "Y" : "H",
                  tile_i[trace_ring].hdr.ctx, tile_i[trace_ring].hdr.group_last,
                  grp_eng[tile_i[trace_ring].hdr.ctx], ring_ok[trace_ring],
                  tile_bw_ok_i[trace_ring], tile_bw_wait_i[trace_ring], ring_req[trace_ring],
                  turn[trace_ring], slot_free_q, rec_avail, $clog2(int'(tile_take_o)), eng_idx,
                  cnt_q[trace_ring]));
      end
      if (tile_take_o[trace_ring]) begin
        $display("jm-disp-trace cyc %0d ring %0d TAKEN kind %s ctx %0d last %0d eng %0d after %0d",
                 cyc_q, trace_ring, (tile_i[trace_ring].hdr.kind == TILE_Y) ? "Y" : "H",
                 tile_i[trace_ring].hdr.ctx, tile_i[trace_ring].hdr.group_last, eng_idx,
                 cnt_q[trace_ring]);
      end
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_ring
    a_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q[r] <= BOUND)
    else
      $error(
          "%s",
          $sformatf(
              {
                "vtm_job_mgr_disp_chk: ring %0d's tile waited while %0d tiles of ",
                "other rings took an engine it could use (bound %0d)"
              },
              r,
              cnt_q[r],
              BOUND
          )
      );
  end

endmodule

bind vtm_tile_disp vtm_job_mgr_disp_chk #(
    .NUM_RINGS(NUM_RINGS),
    .NUM_QR   (NUM_QR),
    .SLOTS    (SLOTS)
) u_vtm_job_mgr_disp_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tile_req_i    (tile_req_i),
    .tile_valid_i  (tile_valid_i),
    .tile_i        (tile_i),
    .tile_bw_ok_i  (tile_bw_ok_i),
    .tile_bw_wait_i(tile_bw_wait_i),
    .tile_take_o   (tile_take_o),
    .take          (take),
    .eng_idx       (eng_idx),
    .slot_free_q   (slot_free_q),
    .rec_avail     (rec_avail),
    .grp_eng       (grp_eng),
    .ring_ok       (ring_ok),
    .ring_req      (ring_req),
    .prio_mask_q   (u_ring_arb.prio_mask_q)
);
