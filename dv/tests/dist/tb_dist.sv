// tb_dist: unit testbench of vtm_rz_dist (unit page "vtm_rz_dist (R/z distributor)";
// specification chapter "Interfaces between units": tile order, record free, vtm_qr_vec_t,
// vtm_rep_vec_t, vtm_lane_in_t, lane credit, kill mask; chapter "Architecture": ordering rules).
// Function: 500 MHz clock, reset, the unit at the parameters below with its bound checker
//   (vtm_rz_dist_chk), and models of its neighbours written from the specification:
//   - a job-manager model: job streams (one context each) split into groups of G vectors, a
//     TILE_H tile and then TILE_Y tiles of up to four vectors per group, all on one engine
//     chosen per group; a group of more than one tile holds a record entry of its engine (with
//     a generation bit) from its TILE_H tile until the distributor reports the group's last
//     vector, or, after an abort, until the context is freed; tile order entries in dispatch
//     order; the kill mask (set on an abort, cleared when the context's last vector retired);
//   - QR engine and rotation replay outputs: each source offers its tiles' vectors in dispatch
//     order, with random gaps (valid/ready, held until taken);
//   - lanes: an input FIFO of LANE_DEPTH entries each, random pops, credits returned one per
//     pop after a random delay; a vector that arrives at a full FIFO is an error;
//   - the output reorder: REORDER_DEPTH slots, a vector's slot the low bits of its sequence
//     number, released strictly in sequence order after the lane finished it, one free pulse
//     per release; a vector whose slot is in use, or one more than REORDER_DEPTH outstanding,
//     is an error.
//   Reference model of the unit (cycle level, from the unit page): a vector is sent in cycle t
//   when the head of the tile order (taken in an earlier cycle) names a source whose next
//   vector was taken in an earlier cycle, a reorder slot is free (REORDER_DEPTH credits, one
//   per vector, one back per free pulse, each visible the cycle after) and a lane holds a credit
//   (LANE_DEPTH each, the same way); the lane is the round-robin choice among the lanes that
//   hold all their credits, else among the lanes that hold one (lowest at or above the
//   pointer, the pointer moves past each grant, lane 0 first after reset). The lane strobe and
//   data follow in cycle t + 3; the record-free pulse of a group's last vector in t + 1. Tag:
//   seq from 0, vec_index = vec_first + vec, llr_addr = header llr_addr + vec * llr_bytes,
//   job_last on the job's last vector, killed = read error or kill-mask bit in cycle t; R of a
//   TILE_H tile its own, of a TILE_Y tile its group's TILE_H R. Ready of a QR output may be low
//   only while its queue holds 24 vectors or six tiles' R, of a replay output only while its
//   queue holds 8 vectors, of the order input only while the order queue holds two entries.
//   The stall status outputs (dist_dbg_no_slot_o, dist_dbg_no_credit_o) are set exactly while
//   the next vector is there and waits for a reorder slot or a lane credit. The lane FIFO and
//   reorder checks apply to every strobe the unit makes, expected or not.
//   Tests (+TEST=): tb_dist_random, tb_dist_kill, tb_dist_backpressure, tb_dist_rate,
//   tb_dist_lanes (every case of the lane choice a number of times), with a suffix _tc for the
//   test-chip build (one engine, one lane, 16 reorder entries). A cycle watchdog (+MAX_CYCLES=)
//   fails a test that does not end; the run stops at the tenth error (+MAX_ERRORS=). Prints
//   TEST PASSED or TEST FAILED.
// Latency: none (testbench).
// Handshakes: jm_dist_order, qr_dist, rep_dist valid/ready; lanes credit; pulses.
module tb_dist #(
    parameter int unsigned NUM_QR        = 2,
    parameter int unsigned NUM_LANES     = 4,
    parameter int unsigned LANE_DEPTH    = 2,
    parameter int unsigned REC_DEPTH     = 8,
    parameter int unsigned REORDER_DEPTH = 128
);
  import vtm_pkg::*;
  import tb_dist_pkg::*;

  localparam int unsigned NSRC = 2 * NUM_QR;  // source index: 2 * engine + kind
  // Queue sizes of the unit page, section "Input queues".
  localparam int unsigned QR_Q_VECS = 24;
  localparam int unsigned QR_Q_TILES = 6;
  localparam int unsigned REP_Q_VECS = 8;
  localparam int unsigned ORD_Q = 2;
  localparam int unsigned MAX_STREAMS = 8;
  localparam int unsigned NRES = 1 + NSRC + NUM_LANES + 1;  // stall phases: order, sources,
                                                            // lanes, reorder
  localparam int unsigned RES_ROB = NRES - 1;

  typedef struct {
    int unsigned     id;
    int unsigned     vec;
    longint unsigned acc;
  } src_ent_t;
  typedef struct {
    int unsigned     id;
    longint unsigned acc;
  } ord_ent_t;
  typedef struct {
    longint unsigned due;
    int unsigned     lane;
    vtm_lane_in_t    data;
    int unsigned     id;
    int unsigned     vec;
  } strobe_t;
  typedef struct {
    longint unsigned due;
    vtm_rec_free_t   data;
  } rfree_t;

  logic                            clk;
  logic                            rst_n;
  logic                            ord_valid;
  logic                            ord_ready;
  vtm_dist_order_t                 ord_data;
  logic            [   NUM_QR-1:0] qr_valid;
  logic            [   NUM_QR-1:0] qr_ready;
  vtm_qr_vec_t     [   NUM_QR-1:0] qr_data;
  logic            [   NUM_QR-1:0] rep_valid;
  logic            [   NUM_QR-1:0] rep_ready;
  vtm_rep_vec_t    [   NUM_QR-1:0] rep_data;
  logic                            rf_valid;
  vtm_rec_free_t                   rf_data;
  vtm_ctx_mask_t                   kill_mask;
  logic                            rob_free;
  logic            [NUM_LANES-1:0] lane_valid;
  vtm_lane_in_t                    lane_data;
  logic            [NUM_LANES-1:0] lane_credit;
  logic                            dbg_no_credit;
  logic                            dbg_no_slot;

  vtm_rz_dist #(
      .NUM_QR       (NUM_QR),
      .REC_DEPTH    (REC_DEPTH),
      .NUM_LANES    (NUM_LANES),
      .LANE_DEPTH   (LANE_DEPTH),
      .REORDER_DEPTH(REORDER_DEPTH)
  ) u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .jm_dist_order_valid_i   (ord_valid),
      .jm_dist_order_ready_o   (ord_ready),
      .jm_dist_order_i         (ord_data),
      .qr_dist_valid_i         (qr_valid),
      .qr_dist_ready_o         (qr_ready),
      .qr_dist_data_i          (qr_data),
      .rep_dist_valid_i        (rep_valid),
      .rep_dist_ready_o        (rep_ready),
      .rep_dist_data_i         (rep_data),
      .dist_jm_rec_free_valid_o(rf_valid),
      .dist_jm_rec_free_o      (rf_data),
      .kill_mask_i             (kill_mask),
      .rob_dist_free_i         (rob_free),
      .dist_lane_valid_o       (lane_valid),
      .dist_lane_data_o        (lane_data),
      .lane_dist_credit_i      (lane_credit),
      .dist_dbg_no_credit_o    (dbg_no_credit),
      .dist_dbg_no_slot_o      (dbg_no_slot)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  // ---------------------------------------------------------------------------------------------
  // Random numbers: xorshift32, the same sequence on every simulator for a given seed.
  // ---------------------------------------------------------------------------------------------
  int unsigned rng;
  function automatic int unsigned rnd();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction
  function automatic bit chance(int unsigned pm);
    return (rnd() % 1000) < pm;
  endfunction
  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    return (hi <= lo) ? lo : lo + rnd() % (hi - lo + 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  string test_name;
  dist_knobs kn;
  longint unsigned cyc;  // the cycle being evaluated
  int unsigned errors;
  int unsigned max_errors;  // +MAX_ERRORS=, default 10: the run stops at this many
  bit done;

  dist_tile tiles[int unsigned];  // dispatched, not yet wholly sent
  int unsigned next_id;
  int unsigned n_dispatched;
  // Inputs: what is to be offered, and what is offered in the current cycle
  int unsigned ord_drv_q[$];
  int unsigned src_drv_q[NSRC][$];
  int unsigned src_drv_vec[NSRC];
  bit ord_off;
  int unsigned ord_off_id;
  bit src_off[NSRC];
  int unsigned src_off_id[NSRC];
  int unsigned src_off_vec[NSRC];
  // Reference model of the unit
  ord_ent_t m_ord[$];
  src_ent_t m_src[NSRC][$];
  int unsigned m_rheld[NUM_QR];  // tiles whose R the QR queue holds
  int unsigned m_rob_cnt;
  int unsigned m_lane_cnt[NUM_LANES];
  int unsigned m_rr_ptr;
  logic [SEQ_W-1:0] m_seq;
  strobe_t m_strobe_q[$];
  rfree_t m_rf_q[$];
  // Lanes and reorder
  int unsigned lane_fifo[NUM_LANES][$];  // strobe numbers
  int unsigned lane_cred_pend[NUM_LANES];
  int unsigned rob_q[$];  // strobe numbers in sequence order
  longint unsigned rob_done[int unsigned];
  int unsigned rob_stream[int unsigned];
  int unsigned rob_slot_of[int unsigned];
  bit rob_slot_busy[REORDER_DEPTH];
  int unsigned n_strobes;
  longint unsigned stall_until[NRES];
  // Job-manager model
  int unsigned st_ctx[MAX_STREAMS];
  bit st_busy[MAX_STREAMS];  // the context holds a job
  bit st_active[MAX_STREAMS];  // its job still dispatches tiles
  bit st_aborted[MAX_STREAMS];
  int unsigned st_inflight[MAX_STREAMS];  // vectors dispatched, not released
  longint unsigned st_wait[MAX_STREAMS];
  vtm_det_params_t st_params[MAX_STREAMS];
  int unsigned st_llr_bytes[MAX_STREAMS];
  int unsigned st_g[MAX_STREAMS];
  int unsigned st_count[MAX_STREAMS];
  int unsigned st_next[MAX_STREAMS];
  int unsigned st_vbase[MAX_STREAMS];
  logic [AXI_AW-1:0] st_llr_base[MAX_STREAMS];
  bit st_capture[MAX_STREAMS];
  int unsigned st_grp_rem[MAX_STREAMS];
  bit st_grp_open[MAX_STREAMS];  // a multi-tile group with tiles to come
  bit st_grp_multi[MAX_STREAMS];
  bit st_grp_reuse[MAX_STREAMS];
  int unsigned st_grp_engine[MAX_STREAMS];
  int unsigned st_grp_rec[MAX_STREAMS];
  bit st_grp_gen[MAX_STREAMS];
  vtm_rmat_t st_grp_r[MAX_STREAMS];
  bit rec_used[NUM_QR][REC_DEPTH];
  bit rec_gen[NUM_QR][REC_DEPTH];
  bit rec_abandoned[NUM_QR][REC_DEPTH];
  vtm_ctx_mask_t km_next;
  vtm_ctx_mask_t ctx_in_use;
  // Statistics and coverage
  int unsigned n_aborts;
  int unsigned n_abandoned;
  int unsigned n_rec_free;
  int unsigned n_groups_multi;
  int unsigned n_killed;
  int unsigned n_err_vec;
  int unsigned n_mid_kill_tiles;
  int unsigned n_reuse_y;
  int unsigned n_wraps;
  int unsigned qr_ready_low[NUM_QR];
  int unsigned rep_ready_low[NUM_QR];
  int unsigned ord_ready_low;
  int unsigned rob_full_cycles;
  int unsigned credit_out[NUM_LANES];
  int unsigned n_h_to_y;  // a TILE_Y vector sent in the cycle after a TILE_H vector
  // Cases of the lane choice (unit page, "Contract" and "Operation"), counted per vector sent:
  // a lane holds all its credits and one with fewer was passed over for it; no lane holds all
  // its credits, the vector goes to one with a credit (per lane); the round robin chose a lane
  // other than the lowest-index candidate; the pointer wrapped past the highest lane.
  int unsigned n_lane_full_pick;
  int unsigned n_lane_full_first;
  int unsigned n_lane_fallback[NUM_LANES];
  int unsigned n_lane_rr_skip;
  int unsigned n_lane_rr_wrap;
  bit last_sent_h;
  longint unsigned last_send_cyc;
  longint unsigned strobe_cyc[$];  // for the rate check

  function automatic void error(string msg);
    errors++;
    $display("TEST ERROR: cycle %0d: %s", cyc, msg);
    if (errors >= max_errors) begin
      $display("%s: %0d errors, stopping", test_name, errors);
      $display("TEST FAILED");
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------------
  function automatic vtm_rmat_t rand_r();
    vtm_rmat_t r;
    for (int i = 0; i < int'(NT_MAX); i++) begin
      for (int j = 0; j < int'(NT_MAX); j++) r[i][j] = vtm_rz_cplx_t'(rnd());
    end
    return r;
  endfunction

  function automatic vtm_zvec_t rand_z();
    vtm_zvec_t z;
    for (int i = 0; i < int'(NT_MAX); i++) z[i] = vtm_rz_cplx_t'(rnd());
    return z;
  endfunction

  function automatic vtm_qr_vec_t garbage_qr();
    logic [$bits(vtm_qr_vec_t)-1:0] v;
    v = '0;
    for (int i = 0; i < ($bits(vtm_qr_vec_t) + 31) / 32; i++) v = (v << 32) | rnd();
    return vtm_qr_vec_t'(v);
  endfunction

  function automatic vtm_rep_vec_t garbage_rep();
    logic [$bits(vtm_rep_vec_t)-1:0] v;
    v = '0;
    for (int i = 0; i < ($bits(vtm_rep_vec_t) + 31) / 32; i++) v = (v << 32) | rnd();
    return vtm_rep_vec_t'(v);
  endfunction

  function automatic bit stalled(int unsigned res);
    return cyc + 1 < stall_until[res];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Job-manager model
  // ---------------------------------------------------------------------------------------------
  function automatic void start_job(int unsigned s);
    int unsigned nt;
    int unsigned nr;
    int unsigned m;
    nt = urange(1, NT_MAX);
    nr = urange(nt, NR_MAX);
    st_params[s].nt = NT_W'(nt);
    st_params[s].nr = NR_W'(nr);
    st_params[s].modu = vtm_mod_e'(rnd() % 4);
    st_params[s].k = K_W'(urange(1, K_LIMIT));
    st_params[s].scale = LLR_SCALE_W'(rnd());
    st_params[s].clip = LLR_CLIP_W'(urange(1, 127));
    st_params[s].llr_inv = rnd() % 2;
    m = 2 * (int'(st_params[s].modu) + 1);
    st_llr_bytes[s] = nt * m;
    case (rnd() % 6)
      0: st_g[s] = urange(1, Y_PER_TILE);
      1: st_g[s] = 3 * Y_PER_TILE;
      2: st_g[s] = Y_PER_TILE + 1;
      default: st_g[s] = urange(1, kn.g_max);
    endcase
    st_count[s] = urange(1, kn.job_max);
    st_vbase[s] = chance(300) ? urange(0, (1 << VCOUNT_W) - st_count[s]) : 0;
    st_llr_base[s] = {8'(rnd()), 32'(rnd())};
    if (chance(100)) st_llr_base[s] = '1 - AXI_AW'(urange(0, 200));
    st_capture[s] = chance(200);
    st_next[s] = 0;
    st_grp_rem[s] = 0;
    st_grp_open[s] = 0;
    st_busy[s] = 1;
    st_active[s] = 1;
    st_aborted[s] = 0;
  endfunction

  // Dispatch the next tile of stream s; 0 when it must wait for a record entry.
  function automatic bit try_emit(int unsigned s);
    dist_tile t;
    int unsigned g;
    int unsigned nv;
    int unsigned e;
    int unsigned rec;
    int unsigned cand[$];
    vtm_tile_kind_e kind;
    logic [191:0] hdr_bits;
    hdr_bits = '0;
    if (st_grp_rem[s] == 0) begin
      g = st_g[s] < st_count[s] - st_next[s] ? st_g[s] : st_count[s] - st_next[s];
      if (g > Y_PER_TILE) begin
        for (int unsigned ee = 0; ee < NUM_QR; ee++) begin
          for (int unsigned k = 0; k < REC_DEPTH; k++) begin
            if (!rec_used[ee][k]) begin
              cand.push_back(ee);
              break;
            end
          end
        end
        if (cand.size() == 0) return 0;
        e = cand[rnd()%cand.size()];
        cand.delete();
        for (int unsigned k = 0; k < REC_DEPTH; k++) if (!rec_used[e][k]) cand.push_back(k);
        rec = cand[rnd()%cand.size()];
        rec_used[e][rec] = 1;
        rec_gen[e][rec] = !rec_gen[e][rec];
        st_grp_reuse[s] = rec_abandoned[e][rec];
        rec_abandoned[e][rec] = 0;
        st_grp_rec[s] = rec;
        st_grp_gen[s] = rec_gen[e][rec];
        st_grp_multi[s] = 1;
        st_grp_open[s] = 1;
        n_groups_multi++;
      end else begin
        e = rnd() % NUM_QR;
        st_grp_multi[s] = 0;
        st_grp_reuse[s] = 0;
      end
      st_grp_engine[s] = e;
      st_grp_rem[s] = g;
      st_grp_r[s] = rand_r();
      kind = TILE_H;
    end else begin
      kind = TILE_Y;
    end
    e = st_grp_engine[s];
    nv = st_grp_rem[s] < Y_PER_TILE ? st_grp_rem[s] : Y_PER_TILE;
    t = new();
    t.id = next_id++;
    t.stream = s;
    t.engine = e;
    t.err = chance(kn.p_err);
    t.multi = st_grp_multi[s];
    t.reuse_abandoned = st_grp_reuse[s];
    t.r = st_grp_r[s];
    for (int unsigned v = 0; v < Y_PER_TILE; v++) t.z[v] = rand_z();
    // Header fields the unit does not use are random too.
    for (int i = 0; i < 6; i++) hdr_bits = (hdr_bits << 32) | rnd();
    t.hdr = vtm_tile_hdr_t'(hdr_bits[$bits(vtm_tile_hdr_t)-1:0]);
    t.hdr.ctx = CTX_W'(st_ctx[s]);
    t.hdr.ring = RING_W'(st_ctx[s] / CTX_PER_RING);
    t.hdr.kind = kind;
    t.hdr.params = st_params[s];
    t.hdr.nvec = YT_W'(nv);
    t.hdr.vec_first = VCOUNT_W'(st_vbase[s] + st_next[s]);
    t.hdr.llr_addr = st_llr_base[s] + AXI_AW'(st_next[s] * st_llr_bytes[s]);
    t.hdr.llr_bytes = LLR_BYTES_W'(st_llr_bytes[s]);
    t.hdr.rec = t.multi ? REC_W'(st_grp_rec[s]) : '0;
    t.hdr.rec_gen = t.multi ? st_grp_gen[s] : 1'b0;
    t.hdr.capture = st_capture[s];
    st_grp_rem[s] -= nv;
    st_next[s] += nv;
    t.hdr.group_last = (st_grp_rem[s] == 0);
    t.hdr.job_last   = (st_next[s] == st_count[s]);
    if (t.hdr.group_last) st_grp_open[s] = 0;
    if (t.hdr.job_last) st_active[s] = 0;
    st_inflight[s] += nv;
    tiles[t.id] = t;
    ord_drv_q.push_back(t.id);
    src_drv_q[2*e+int'(kind)].push_back(t.id);
    n_dispatched++;
    return 1;
  endfunction

  function automatic void abort(int unsigned s);
    if (n_aborts >= kn.abort_max || !st_busy[s] || st_aborted[s]) return;
    st_aborted[s] = 1;
    st_active[s] = 0;
    km_next[st_ctx[s]] = 1'b1;
    n_aborts++;
  endfunction

  function automatic void jm_step();
    int unsigned order[$];
    // Free contexts whose vectors have all retired; an open group's entry is freed here.
    for (int unsigned s = 0; s < kn.n_streams; s++) begin
      if (st_busy[s] && !st_active[s] && st_inflight[s] == 0) begin
        if (st_aborted[s]) km_next[st_ctx[s]] = 1'b0;
        if (st_grp_open[s]) begin
          rec_used[st_grp_engine[s]][st_grp_rec[s]] = 0;
          rec_abandoned[st_grp_engine[s]][st_grp_rec[s]] = 1;
          st_grp_open[s] = 0;
          n_abandoned++;
        end
        st_busy[s] = 0;
        st_aborted[s] = 0;
        st_wait[s] = cyc + urange(1, 20);
      end
    end
    if (kn.p_abort_any != 0 && chance(kn.p_abort_any)) begin
      int unsigned s;
      s = rnd() % kn.n_streams;
      if (st_inflight[s] != 0) abort(s);
    end
    // Kill bits of contexts that no job uses: random levels, which must change nothing.
    if (kn.p_mask_noise != 0 && chance(kn.p_mask_noise)) begin
      int unsigned c;
      c = rnd() % CTX_LIMIT;
      if (!ctx_in_use[c]) km_next[c] = !km_next[c];
    end
    for (int unsigned s = 0; s < kn.n_streams; s++) begin
      if (!st_busy[s] && cyc >= st_wait[s] && n_dispatched < kn.n_tiles) start_job(s);
    end
    if (tiles.size() >= kn.backlog_max || !chance(kn.p_dispatch)) return;
    for (int unsigned s = 0; s < kn.n_streams; s++) if (st_active[s]) order.push_back(s);
    order.shuffle();
    foreach (order[i]) if (try_emit(order[i])) break;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model: expected lane payload of vector vec of tile t sent in the current cycle.
  // ---------------------------------------------------------------------------------------------
  function automatic vtm_lane_in_t expect_vec(dist_tile t, int unsigned vec);
    vtm_lane_in_t d;
    d.tag.ctx = t.hdr.ctx;
    d.tag.ring = t.hdr.ring;
    d.tag.seq = m_seq;
    d.tag.vec_index = t.hdr.vec_first + VCOUNT_W'(vec);
    d.tag.llr_addr = t.hdr.llr_addr + AXI_AW'(vec * int'(t.hdr.llr_bytes));
    d.tag.llr_bytes = t.hdr.llr_bytes;
    d.tag.job_last = t.hdr.job_last && (vec == t.nvec() - 1);
    d.tag.killed = t.err || kill_mask[t.hdr.ctx];
    d.tag.capture = t.hdr.capture;
    d.params = t.hdr.params;
    d.r = t.r;
    d.z = t.z[vec];
    return d;
  endfunction

  function automatic string diff_lane(vtm_lane_in_t got, vtm_lane_in_t exp);
    string s;
    s = "";
    if (got.tag.ctx !== exp.tag.ctx) s = {s, $sformatf(" ctx %0d/%0d", got.tag.ctx, exp.tag.ctx)};
    if (got.tag.ring !== exp.tag.ring)
      s = {s, $sformatf(" ring %0d/%0d", got.tag.ring, exp.tag.ring)};
    if (got.tag.seq !== exp.tag.seq) s = {s, $sformatf(" seq %0d/%0d", got.tag.seq, exp.tag.seq)};
    if (got.tag.vec_index !== exp.tag.vec_index)
      s = {s, $sformatf(" vec_index %0d/%0d", got.tag.vec_index, exp.tag.vec_index)};
    if (got.tag.llr_addr !== exp.tag.llr_addr)
      s = {s, $sformatf(" llr_addr %h/%h", got.tag.llr_addr, exp.tag.llr_addr)};
    if (got.tag.llr_bytes !== exp.tag.llr_bytes)
      s = {s, $sformatf(" llr_bytes %0d/%0d", got.tag.llr_bytes, exp.tag.llr_bytes)};
    if (got.tag.job_last !== exp.tag.job_last)
      s = {s, $sformatf(" job_last %b/%b", got.tag.job_last, exp.tag.job_last)};
    if (got.tag.killed !== exp.tag.killed)
      s = {s, $sformatf(" killed %b/%b", got.tag.killed, exp.tag.killed)};
    if (got.tag.capture !== exp.tag.capture)
      s = {s, $sformatf(" capture %b/%b", got.tag.capture, exp.tag.capture)};
    if (got.params !== exp.params) s = {s, " params"};
    if (got.r !== exp.r) s = {s, " R"};
    if (got.z !== exp.z) s = {s, " z"};
    return {s, " (got/expected)"};
  endfunction

  // The round-robin lane choice: lowest requester at or above the pointer, else the lowest.
  function automatic int unsigned rr_pick(logic [NUM_LANES-1:0] req);
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      int unsigned l;
      l = (m_rr_ptr + i) % NUM_LANES;
      if (req[l]) return l;
    end
    return 0;
  endfunction

  // Which case of the lane choice the model's pick of lane (from the candidates full, else
  // some, at the pointer m_rr_ptr before it moves) is.
  function automatic void count_lane_case(logic [NUM_LANES-1:0] full, logic [NUM_LANES-1:0] some,
                                          int unsigned lane);
    logic [NUM_LANES-1:0] cand;
    cand = (full != '0) ? full : some;
    if (full != '0) n_lane_full_pick++;
    if (full != '0 && (some & ~full) != '0) n_lane_full_first++;
    if (full == '0) n_lane_fallback[lane]++;
    for (int unsigned l = 0; l < lane; l++)
    if (cand[l]) begin
      n_lane_rr_skip++;
      break;
    end
    if (lane < m_rr_ptr) n_lane_rr_wrap++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle: check the outputs of cycle cyc against the model, update the model with the
  // transfers of cycle cyc, then choose the inputs of cycle cyc + 1.
  // ---------------------------------------------------------------------------------------------
  function automatic void check_outputs();
    int unsigned stream;
    stream = MAX_STREAMS;  // none: a strobe the model did not expect
    // Lane strobe and payload against the reference model
    if (m_strobe_q.size() != 0 && m_strobe_q[0].due == cyc) begin
      strobe_t  st;
      dist_tile t;
      st = m_strobe_q.pop_front();
      t = tiles[st.id];
      stream = t.stream;
      if (lane_valid !== NUM_LANES'(1) << st.lane) begin
        error($sformatf(
              "lane strobe %b, expected lane %0d for vector %0d of %s (seq %0d)",
              lane_valid,
              st.lane,
              st.vec,
              t.sprint(),
              st.data.tag.seq
              ));
      end
      if (lane_data !== st.data) begin
        error($sformatf(
              "payload of vector %0d of %s:%s", st.vec, t.sprint(), diff_lane(lane_data, st.data)));
      end
      t.n_sent++;
      if (st.data.tag.killed) begin
        t.n_killed++;
        n_killed++;
        if (!t.err) t.n_kill_mask++;
      end
      if (t.err) n_err_vec++;
      if (t.is_y() && t.reuse_abandoned) n_reuse_y++;
      if (t.n_sent == t.nvec()) begin
        if (t.n_kill_mask != 0 && t.n_kill_mask != t.nvec()) n_mid_kill_tiles++;
        tiles.delete(st.id);
      end
    end else if (lane_valid !== '0) begin
      error($sformatf("lane strobe %b with no vector due", lane_valid));
    end
    // Every strobe the unit makes, expected or not, enters the lane's input FIFO and takes its
    // reorder slot (testbench models, independent of the reference model's timing).
    if (lane_valid !== '0) begin
      int unsigned lane;
      int unsigned slot;
      if (!$onehot(lane_valid)) error($sformatf("lane strobe %b not one-hot", lane_valid));
      lane = $clog2(lane_valid);
      if (lane_fifo[lane].size() >= LANE_DEPTH) begin
        error($sformatf("lane %0d: vector with its input FIFO full (%0d entries)", lane, LANE_DEPTH
              ));
      end
      lane_fifo[lane].push_back(n_strobes);
      slot = int'(lane_data.tag.seq) % REORDER_DEPTH;
      if (rob_q.size() >= REORDER_DEPTH) begin
        error($sformatf("vector sent with all %0d reorder slots in use", REORDER_DEPTH));
      end
      if (rob_slot_busy[slot]) error($sformatf("reorder slot %0d still in use", slot));
      rob_slot_busy[slot] = 1;
      rob_slot_of[n_strobes] = slot;
      rob_stream[n_strobes] = stream;
      rob_q.push_back(n_strobes);
      n_strobes++;
      strobe_cyc.push_back(cyc);
    end
    // Record-entry free report
    if (m_rf_q.size() != 0 && m_rf_q[0].due == cyc) begin
      rfree_t rf;
      rf = m_rf_q.pop_front();
      if (rf_valid !== 1'b1 || rf_data !== rf.data) begin
        error($sformatf(
              "record free: valid %b engine %0d rec %0d, expected engine %0d rec %0d",
              rf_valid,
              rf_data.engine,
              rf_data.rec,
              rf.data.engine,
              rf.data.rec
              ));
      end
      if (!rec_used[rf.data.engine][rf.data.rec]) begin
        $display("TEST ERROR: testbench: entry %0d of engine %0d freed twice", rf.data.rec,
                 rf.data.engine);
        $fatal(1, "testbench");
      end
      rec_used[rf.data.engine][rf.data.rec] = 0;
      n_rec_free++;
    end else if (rf_valid !== 1'b0) begin
      error($sformatf(
            "record free (engine %0d rec %0d) with no group ended", rf_data.engine, rf_data.rec));
    end
    // Ready of the inputs: low only with a full queue.
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      if (qr_ready[e] !== 1'b1) begin
        qr_ready_low[e]++;
        if (m_src[2*e].size() < QR_Q_VECS && m_rheld[e] < QR_Q_TILES) begin
          error($sformatf(
                "QR %0d ready low with %0d vectors and %0d tiles queued",
                e,
                m_src[2*e].size(),
                m_rheld[e]
                ));
        end
      end
      if (rep_ready[e] !== 1'b1) begin
        rep_ready_low[e]++;
        if (m_src[2*e+1].size() < REP_Q_VECS) begin
          error($sformatf("replay %0d ready low with %0d vectors queued", e, m_src[2*e+1].size()));
        end
      end
    end
    if (ord_ready !== 1'b1) begin
      ord_ready_low++;
      if (m_ord.size() < ORD_Q) error($sformatf("order ready low with %0d queued", m_ord.size()));
    end
  endfunction

  function automatic void model_send();
    bit avail;
    bit credit_any;
    bit slot_ok;
    bit send;
    int unsigned q;
    dist_tile t;
    logic [NUM_LANES-1:0] full;
    logic [NUM_LANES-1:0] some;
    avail = 0;
    q = 0;
    if (m_ord.size() != 0 && m_ord[0].acc < cyc) begin
      t = tiles[m_ord[0].id];
      q = 2 * t.engine + int'(t.is_y());
      avail = m_src[q].size() != 0 && m_src[q][0].acc < cyc;
    end
    full = '0;
    some = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      full[l] = m_lane_cnt[l] == LANE_DEPTH;
      some[l] = m_lane_cnt[l] != 0;
      if (m_lane_cnt[l] == 0) credit_out[l]++;
    end
    credit_any = some != '0;
    slot_ok = m_rob_cnt != 0;
    if (!slot_ok) rob_full_cycles++;
    send = avail && credit_any && slot_ok;
    // Stall status (port comment of the unit): set only while the next vector is there and
    // waits for that resource; when it waits for both, at least one of them is set.
    if (!(avail && !slot_ok && !credit_any)) begin
      if (dbg_no_slot !== (avail && !slot_ok) || dbg_no_credit !== (avail && !credit_any))
        error($sformatf(
              "stall status no_slot %b no_credit %b (vector there %b, slot %b, %s %b)",
              dbg_no_slot,
              dbg_no_credit,
              avail,
              slot_ok,
              "credit",
              credit_any
              ));
    end else if (dbg_no_slot !== 1'b1 && dbg_no_credit !== 1'b1) begin
      error("neither stall status set while the vector waits for a slot and a credit");
    end
    if (send) begin
      src_ent_t ent;
      strobe_t st;
      int unsigned lane;
      bit last;
      ent = m_src[q].pop_front();
      // The sources offer each tile's vectors in dispatch order; a mismatch is a testbench
      // fault.
      if (ent.id != t.id) begin
        $display("TEST ERROR: testbench: queue %0d holds tile %0d, order head %0d", q, ent.id,
                 t.id);
        $fatal(1, "testbench");
      end
      lane = rr_pick(full != '0 ? full : some);
      count_lane_case(full, some, lane);
      m_rr_ptr = (lane + 1) % NUM_LANES;
      m_lane_cnt[lane]--;
      m_rob_cnt--;
      st.due  = cyc + 3;
      st.lane = lane;
      st.data = expect_vec(t, ent.vec);
      st.id   = t.id;
      st.vec  = ent.vec;
      m_strobe_q.push_back(st);
      last = ent.vec == t.nvec() - 1;
      if (!t.is_y() && last) m_rheld[t.engine]--;
      if (last) void'(m_ord.pop_front());
      if (t.is_y() && last && t.hdr.group_last) begin
        rfree_t rf;
        rf.due = cyc + 1;
        rf.data.engine = QR_IDX_W'(t.engine);
        rf.data.rec = t.hdr.rec;
        m_rf_q.push_back(rf);
      end
      if (t.is_y() && last_sent_h && last_send_cyc + 1 == cyc) n_h_to_y++;
      last_sent_h   = !t.is_y();
      last_send_cyc = cyc;
      if (m_seq == '1) n_wraps++;
      m_seq++;
      // Abort of the context after this vector, so that the rest of its tile is killed.
      if (!last && kn.p_abort_mid != 0 && !kill_mask[t.hdr.ctx] && chance(kn.p_abort_mid))
        abort(t.stream);
    end
    // Credits and frees of this cycle count from the next one.
    if (rob_free === 1'b1) m_rob_cnt++;
    for (int unsigned l = 0; l < NUM_LANES; l++) if (lane_credit[l] === 1'b1) m_lane_cnt[l]++;
  endfunction

  function automatic void take_inputs();
    if (ord_valid && ord_ready) begin
      ord_ent_t o;
      o.id  = ord_off_id;
      o.acc = cyc;
      m_ord.push_back(o);
      ord_off = 0;
    end
    for (int unsigned q = 0; q < NSRC; q++) begin
      bit hs;
      int unsigned e;
      e  = q / 2;
      hs = (q % 2 == 0) ? (qr_valid[e] && qr_ready[e]) : (rep_valid[e] && rep_ready[e]);
      if (hs) begin
        src_ent_t s;
        s.id  = src_off_id[q];
        s.vec = src_off_vec[q];
        s.acc = cyc;
        m_src[q].push_back(s);
        if (q % 2 == 0 && s.vec == 0) m_rheld[e]++;
        src_off[q] = 0;
        src_drv_vec[q]++;
        if (src_drv_vec[q] == tiles[s.id].nvec()) begin
          void'(src_drv_q[q].pop_front());
          src_drv_vec[q] = 0;
        end
      end
    end
  endfunction

  // Lanes, reorder, stalls, job manager and the inputs of the next cycle.
  task automatic world_step();
    logic [NUM_LANES-1:0] cred;
    logic rf;
    for (int unsigned r = 0; r < NRES; r++) begin
      if (cyc >= stall_until[r] && kn.stall_pm != 0 && chance(kn.stall_pm))
        stall_until[r] = cyc + 1 + urange(1, kn.stall_max);
    end
    cred = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (lane_fifo[l].size() != 0 && !stalled(1 + NSRC + l) && chance(kn.p_pop)) begin
        int unsigned n;
        n = lane_fifo[l].pop_front();
        rob_done[n] = cyc + 1 + urange(0, kn.proc_max);
        lane_cred_pend[l]++;
      end
      if (lane_cred_pend[l] != 0 && chance(kn.p_credit)) begin
        cred[l] = 1'b1;
        lane_cred_pend[l]--;
      end
    end
    rf = 1'b0;
    if (rob_q.size() != 0 && rob_done.exists(
            rob_q[0]
        ) && rob_done[rob_q[0]] <= cyc + 1 && !stalled(
            RES_ROB
        ) && chance(
            kn.p_rob
        )) begin
      int unsigned n;
      n = rob_q.pop_front();
      rf = 1'b1;
      rob_slot_busy[rob_slot_of[n]] = 0;
      if (rob_stream[n] < MAX_STREAMS) st_inflight[rob_stream[n]]--;
      rob_done.delete(n);
      rob_slot_of.delete(n);
      rob_stream.delete(n);
    end
    jm_step();
    // Order input
    if (!ord_off && ord_drv_q.size() != 0 && (kn.src_always || (!stalled(
            0
        ) && chance(
            kn.p_ord
        )))) begin
      ord_off = 1;
      ord_off_id = ord_drv_q.pop_front();
    end
    if (ord_off) begin
      vtm_dist_order_t o;
      o.engine = QR_IDX_W'(tiles[ord_off_id].engine);
      o.kind   = tiles[ord_off_id].hdr.kind;
      ord_valid <= 1'b1;
      ord_data  <= o;
    end else begin
      ord_valid <= 1'b0;
      ord_data  <= vtm_dist_order_t'(2'(rnd()));
    end
    // Source outputs
    for (int unsigned q = 0; q < NSRC; q++) begin
      int unsigned e;
      e = q / 2;
      if (!src_off[q] && src_drv_q[q].size() != 0 && (kn.src_always || (!stalled(
              1 + q
          ) && chance(
              kn.p_src
          )))) begin
        src_off[q] = 1;
        src_off_id[q] = src_drv_q[q][0];
        src_off_vec[q] = src_drv_vec[q];
      end
      if (q % 2 == 0) begin
        if (src_off[q]) begin
          dist_tile t;
          vtm_qr_vec_t d;
          t = tiles[src_off_id[q]];
          d.hdr = t.hdr;
          d.vec = YT_W'(src_off_vec[q]);
          d.last = src_off_vec[q] == t.nvec() - 1;
          d.err = t.err;
          d.r = t.r;
          d.z = t.z[src_off_vec[q]];
          qr_valid[e] <= 1'b1;
          qr_data[e]  <= d;
        end else begin
          qr_valid[e] <= 1'b0;
          qr_data[e]  <= garbage_qr();
        end
      end else begin
        if (src_off[q]) begin
          dist_tile t;
          vtm_rep_vec_t d;
          t = tiles[src_off_id[q]];
          d.hdr = t.hdr;
          d.vec = YT_W'(src_off_vec[q]);
          d.last = src_off_vec[q] == t.nvec() - 1;
          d.err = t.err;
          d.z = t.z[src_off_vec[q]];
          rep_valid[e] <= 1'b1;
          rep_data[e]  <= d;
        end else begin
          rep_valid[e] <= 1'b0;
          rep_data[e]  <= garbage_rep();
        end
      end
    end
    lane_credit <= cred;
    rob_free <= rf;
    kill_mask <= km_next;
  endtask

  function automatic bit all_done();
    if (n_dispatched < kn.n_tiles) return 0;
    for (int unsigned s = 0; s < kn.n_streams; s++) if (st_busy[s]) return 0;
    return tiles.size() == 0 && rob_q.size() == 0 && m_strobe_q.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------------------------
  function automatic bit set_knobs(string base);
    kn = new();
    case (base)
      "tb_dist_random": begin
        kn.n_tiles = 6000;
      end
      "tb_dist_kill": begin
        kn.n_tiles = 6000;
        kn.n_streams = 6;
        kn.p_abort_mid = 60;
        kn.p_abort_any = 3;
        kn.abort_max = 250;
        kn.p_pop = 150;
        kn.need_mid_kill = 1;
        kn.need_reuse = 1;
      end
      "tb_dist_backpressure": begin
        kn.n_tiles = 4000;
        kn.n_streams = 6;
        kn.backlog_max = 60;
        kn.p_ord = 400;
        kn.p_src = 500;
        kn.p_pop = 250;
        kn.p_credit = 400;
        kn.p_rob = 300;
        kn.proc_max = 60;
        kn.stall_pm = 8;
        kn.stall_max = 300;
        kn.need_ready_low = 1;
        kn.need_rob_full = 1;
        kn.need_credit_out = 1;
      end
      "tb_dist_rate": begin
        kn.n_tiles = 25000;
        kn.n_streams = 6;
        kn.g_max = 40;
        kn.job_max = 200;
        kn.backlog_max = 80;
        kn.p_dispatch = 1000;
        kn.p_pop = 1000;
        kn.p_credit = 1000;
        kn.p_rob = 1000;
        kn.proc_max = 3;
        kn.stall_pm = 0;
        kn.p_err = 20;
        kn.src_always = 1;
        kn.rate_check = NUM_LANES * LANE_DEPTH >= 6;
        kn.need_wrap = 1;
        kn.max_cycles = 200000;
      end
      // The lane choice: lanes that pop and return their credits slowly and at different
      // times, so that vectors find every mix of lanes with all, some and no credits; each
      // case of the choice must be seen need_lane_cases times (the reference model checks the
      // lane of every vector).
      "tb_dist_lanes": begin
        kn.n_tiles = 3000;
        kn.n_streams = 6;
        kn.backlog_max = 40;
        kn.p_src = 900;
        kn.p_ord = 900;
        kn.p_pop = 200;
        kn.p_credit = 250;
        kn.p_rob = 800;
        kn.proc_max = 10;
        kn.stall_pm = 4;
        kn.stall_max = 40;
        kn.need_lane_cases = 50;
        // One lane (test chip): a faster lane and slower sources, so that the lane also
        // drains and holds all its credits between the sources' vectors.
        if (NUM_LANES == 1) begin
          kn.p_src = 250;
          kn.p_pop = 1000;
          kn.p_credit = 1000;
        end
      end
      default: return 0;
    endcase
    if (kn.n_streams > MAX_STREAMS) kn.n_streams = MAX_STREAMS;
    return 1;
  endfunction

  function automatic void final_checks();
    int unsigned left;
    if (m_strobe_q.size() != 0 || m_rf_q.size() != 0 || tiles.size() != 0)
      error($sformatf(
            "%0d strobes, %0d record frees, %0d tiles still expected",
            m_strobe_q.size(),
            m_rf_q.size(),
            tiles.size()
            ));
    left = 0;
    for (int unsigned e = 0; e < NUM_QR; e++)
    for (int unsigned k = 0; k < REC_DEPTH; k++) if (rec_used[e][k]) left++;
    if (left != 0) error($sformatf("%0d record entries never freed", left));
    if (n_strobes == 0) error("no vector sent");
    if (kn.need_ready_low) begin
      for (int unsigned e = 0; e < NUM_QR; e++) begin
        if (qr_ready_low[e] == 0) error($sformatf("QR %0d ready never low", e));
        if (rep_ready_low[e] == 0) error($sformatf("replay %0d ready never low", e));
      end
      if (ord_ready_low == 0) error("order ready never low");
    end
    if (kn.need_rob_full && rob_full_cycles == 0) error("reorder slots never all in use");
    if (kn.need_credit_out) begin
      for (int unsigned l = 0; l < NUM_LANES; l++)
      if (credit_out[l] == 0) error($sformatf("lane %0d never without a credit", l));
    end
    if (kn.need_mid_kill && n_mid_kill_tiles == 0) error("no tile with killed and live vectors");
    if (kn.need_reuse && n_reuse_y == 0)
      error("no TILE_Y vector of a group on an entry left open by an abort");
    if (kn.need_wrap && n_wraps == 0) error("sequence number never wrapped");
    if (kn.need_lane_cases != 0) begin
      for (int unsigned l = 0; l < NUM_LANES; l++)
      if (n_lane_fallback[l] < kn.need_lane_cases)
        error($sformatf(
              "lane %0d chosen with no lane holding all its credits %0d times (%0d needed)",
              l,
              n_lane_fallback[l],
              kn.need_lane_cases
              ));
      if (n_lane_full_pick < kn.need_lane_cases)
        error($sformatf("a lane holding all its credits chosen %0d times", n_lane_full_pick));
      if (NUM_LANES > 1) begin
        if (n_lane_full_first < kn.need_lane_cases)
          error(
              $sformatf(
              "a lane with all its credits chosen over one with fewer %0d times", n_lane_full_first
              ));
        if (n_lane_rr_skip < kn.need_lane_cases)
          error($sformatf("round robin past the lowest candidate %0d times", n_lane_rr_skip));
        if (n_lane_rr_wrap < kn.need_lane_cases)
          error($sformatf("round robin wrapped %0d times", n_lane_rr_wrap));
      end
    end
    if (n_err_vec == 0) error("no vector with a read error");
    if (n_groups_multi == 0 || n_rec_free == 0) error("no group of more than one tile");
    if (NUM_QR > 1 && n_h_to_y == 0) error("never a TILE_Y vector right after a TILE_H vector");
    if (kn.rate_check) begin
      // One vector per cycle while everything flows: no gap between the 100th strobe and the
      // 100th before the end.
      int unsigned gaps;
      gaps = 0;
      for (int unsigned i = 101; i + 100 < strobe_cyc.size(); i++)
      if (strobe_cyc[i] != strobe_cyc[i-1] + 1) gaps += int'(strobe_cyc[i] - strobe_cyc[i-1] - 1);
      if (strobe_cyc.size() < 1000) error("rate: too few vectors");
      else if (gaps != 0)
        error($sformatf(
              "rate: %0d idle cycles among %0d vectors sent back to back",
              gaps,
              strobe_cyc.size() - 201
              ));
    end
    $display("%s: %0d cycles, %0d tiles, %0d vectors, %0d groups with an entry, %0d entry frees,",
             test_name, cyc, n_dispatched, n_strobes, n_groups_multi, n_rec_free);
    $display("  %0d killed (%0d read errors), %0d aborts, %0d entries left open by an abort,",
             n_killed, n_err_vec, n_aborts, n_abandoned);
    $display("  %0d tiles killed part-way, %0d TILE_Y vectors on re-used open entries,",
             n_mid_kill_tiles, n_reuse_y);
    $display("  %0d TILE_H->TILE_Y back to back, sequence wraps %0d, reorder full %0d cycles,",
             n_h_to_y, n_wraps, rob_full_cycles);
    for (int unsigned e = 0; e < NUM_QR; e++)
    $display(
        "  engine %0d: QR ready low %0d cycles, replay ready low %0d",
        e,
        qr_ready_low[e],
        rep_ready_low[e]
    );
    for (int unsigned l = 0; l < NUM_LANES; l++)
    $display("  lane %0d without a credit %0d cycles", l, credit_out[l]);
    $display("  order ready low %0d cycles", ord_ready_low);
    $display("  lane choice: a lane with all its credits %0d, over a lane with fewer %0d,",
             n_lane_full_pick, n_lane_full_first);
    $display("  round robin past the lowest candidate %0d, wrapped %0d", n_lane_rr_skip,
             n_lane_rr_wrap);
    for (int unsigned l = 0; l < NUM_LANES; l++)
    $display(
        "  lane %0d chosen with no lane holding all its credits %0d times", l, n_lane_fallback[l]
    );
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clocked process: the testbench drives every input with nonblocking assignments after the
  // edge and reads the values of the cycle that ends at the edge.
  // ---------------------------------------------------------------------------------------------
  int unsigned idle_tail;
  always @(posedge clk) begin
    if (kn != null && !done) begin
      if (!rst_n) begin
        ord_valid <= 1'b0;
        qr_valid <= '0;
        rep_valid <= '0;
        lane_credit <= '0;
        rob_free <= 1'b0;
        kill_mask <= km_next;
        ord_data <= vtm_dist_order_t'(2'(rnd()));
        for (int unsigned e = 0; e < NUM_QR; e++) begin
          qr_data[e]  <= garbage_qr();
          rep_data[e] <= garbage_rep();
        end
      end else begin
        check_outputs();
        model_send();
        take_inputs();
        ctx_in_use = '0;
        for (int unsigned s = 0; s < kn.n_streams; s++) ctx_in_use[st_ctx[s]] = 1'b1;
        world_step();
        if (all_done()) begin
          idle_tail++;
          if (idle_tail == 200) begin
            final_checks();
            done = 1;
          end
        end
      end
      cyc++;
    end
  end

  // Cycle watchdog
  initial begin
    longint unsigned max_cycles;
    wait (kn != null);
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = kn.max_cycles;
    repeat (max_cycles) @(posedge clk);
    $display("TEST ERROR: watchdog, %s still running after %0d cycles", test_name, max_cycles);
    $display("  %0d tiles dispatched, %0d vectors sent, %0d tiles pending, %0d strobes due",
             n_dispatched, n_strobes, tiles.size(), m_strobe_q.size());
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  initial begin
    string base;
    int unsigned seed;
    int unsigned ctxs[$];
    rst_n = 1'b0;
    done = 0;
    errors = 0;
    cyc = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_ERRORS=%d", max_errors)) max_errors = 10;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tb_dist_random";
    rng = seed * 32'h9E37_79B9 + 32'h1234_5677;
    if (rng == 0) rng = 1;
    base = test_name;
    if (test_name.len() > 3 && test_name.substr(
            test_name.len() - 3, test_name.len() - 1
        ) == "_tc") begin
      base = test_name.substr(0, test_name.len() - 4);
      if (NUM_QR != 1 || NUM_LANES != 1) begin
        $display("%s needs the test-chip build", test_name);
        $display("TEST FAILED");
        $fatal(1, "wrong build");
      end
    end
    $display("%s: NUM_QR=%0d NUM_LANES=%0d LANE_DEPTH=%0d REC_DEPTH=%0d REORDER_DEPTH=%0d seed %0d",
             test_name, NUM_QR, NUM_LANES, LANE_DEPTH, REC_DEPTH, REORDER_DEPTH, seed);
    if (!set_knobs(base)) begin
      $display("unknown test %s", test_name);
      $display("TEST FAILED");
      $fatal(1, "unknown test");
    end
    // Distinct contexts for the job streams; the others carry random kill bits.
    for (int unsigned c = 0; c < CTX_LIMIT; c++) ctxs.push_back(c);
    ctxs.shuffle();
    for (int unsigned s = 0; s < MAX_STREAMS; s++) begin
      st_ctx[s] = ctxs[s];
      st_busy[s] = 0;
      st_active[s] = 0;
      st_aborted[s] = 0;
      st_inflight[s] = 0;
      st_wait[s] = urange(0, 10);
      st_grp_open[s] = 0;
    end
    km_next = '0;
    for (int unsigned c = 0; c < CTX_LIMIT; c++) km_next[c] = chance(200);
    for (int unsigned s = 0; s < MAX_STREAMS; s++) km_next[st_ctx[s]] = 1'b0;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      m_rheld[e] = 0;
      for (int unsigned k = 0; k < REC_DEPTH; k++) begin
        rec_used[e][k] = 0;
        rec_gen[e][k] = rnd() % 2;
        rec_abandoned[e][k] = 0;
      end
    end
    m_rob_cnt = REORDER_DEPTH;
    for (int unsigned l = 0; l < NUM_LANES; l++) m_lane_cnt[l] = LANE_DEPTH;
    m_rr_ptr = 0;
    m_seq = '0;
    for (int unsigned r = 0; r < NRES; r++) stall_until[r] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (done);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s failed", test_name);
    end
  end
endmodule
