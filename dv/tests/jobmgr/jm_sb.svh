// jm_sb.svh: scoreboard of tb_jobmgr (included in the testbench top).
// Function: samples the unit's ports at every rising clock edge and checks them against the
//   reference model of tb_jobmgr_pkg and the rules of the specification:
//   - descriptor fetches: only while the ring may fetch (RUNNING, no error pending, up to 4
//     cycles after a DRAIN or ABORT), at ring base + 64 * fetch pointer, the pointer starting at
//     CONS when the ring is enabled and at 0 after a SIZE write, advancing in ring order,
//     never at PROD; one read per ring outstanding; a descriptor that arrives while the ring may
//     fetch is validated by jm_check: a bad one (or one with a read error) must halt the ring
//     with its code and address, a good one is the ring's buffered descriptor;
//   - job start (the unit's START event): only with a buffered descriptor, context of the ring,
//     slots alternating, the job tag; the job's tiles (jm_tiles) and its completion are then
//     expected;
//   - tile commands: every header field and the element count equal the next expected tile of
//     the ring; TILE_Y tiles on their group's engine with its record entry and generation; a
//     single-tile group with entry 0; then the tile's fetch commands in order (jm_fetches);
//   - tile order entries: engine and kind of the tile commands, in the same order;
//   - completion: CONS advances by one in ring order for the head job (address base + 64 *
//     CONS), after its status write (descriptor address + 56, status and tag) was answered when
//     the write-back flag is set and with no status write otherwise, with DONE_COUNT + 1, no
//     vector of the job outstanding, and no tile of a completed job left (unless it was killed);
//   - ring state: only the transitions of the state table; HALTED with the expected ERR_CODE,
//     ERR_ADDR and CONS and nothing of the ring left; STOPPED with no job left, after an abort
//     with ERR_CODE ST_ABORTED and ERR_ADDR unchanged; a state the tests expect after a CTRL
//     write must be reached within a few cycles;
//   - interrupt events: JOB_DONE per ST_OK job with the interrupt flag, JOB_ERR per halt or
//     completed abort (counts compared at check points);
//   - kill mask: bits only of rings that were killed, a bit cleared only with no vector of the
//     context outstanding.

typedef struct {
  int unsigned job_id;
  addr_t       addr;
  word_t       tag;
  bit          wb;
  bit          irq;
  vtm_status_e status;
  int unsigned ctx;
  bit          started;
  bit          discard;  // killed after the failure of an older job: never completes
} jm_done_t;

bit sb_en;  // checks on (off until the first reset is released)
int unsigned sb_cons_clr[NUM_RINGS];  // cycles left for CONS to clear after idx_clr
int unsigned sb_ring_starts[NUM_RINGS];
vtm_ring_state_e sb_cmd_state[NUM_RINGS];  // state in the cycle of the last CTRL pulse
int unsigned sb_fetch_idx[NUM_RINGS];
bit sb_fetch_stop[NUM_RINGS];
bit sb_stop_by_cmd[NUM_RINGS];
longint sb_stop_cycle[NUM_RINGS];
bit sb_desc_out[NUM_RINGS];
addr_t sb_desc_addr[NUM_RINGS];
desc_words_t sb_rx_words[NUM_RINGS];
bit sb_rx_err[NUM_RINGS];
bit sb_buf_valid[NUM_RINGS];
addr_t sb_buf_addr[NUM_RINGS];
desc_words_t sb_buf_words[NUM_RINGS];
bit sb_halt_pend[NUM_RINGS];
bit sb_halt_job[NUM_RINGS];  // the pending error is a job's, not a descriptor's
bit sb_killed_job[int unsigned];
vtm_status_e sb_halt_code[NUM_RINGS];
addr_t sb_halt_addr[NUM_RINGS];
bit sb_aborting[NUM_RINGS];
bit sb_kill_ok[NUM_RINGS];
vtm_status_e sb_err_code[NUM_RINGS];
addr_t sb_err_addr[NUM_RINGS];
bit sb_err_check[NUM_RINGS];
jm_tile_t sb_tiles[NUM_RINGS][$];
jm_done_t sb_done[NUM_RINGS][$];
vtm_status_wr_t sb_st_log[NUM_RINGS][$];
int unsigned sb_acks[NUM_RINGS];
bit sb_st_inflight[NUM_RINGS];
bit sb_last_slot_ok[NUM_RINGS];
int unsigned sb_last_slot[NUM_RINGS];
int unsigned sb_exp_done_evt[NUM_RINGS];
int unsigned sb_obs_done_evt[NUM_RINGS];
int unsigned sb_exp_err_evt[NUM_RINGS];
int unsigned sb_obs_err_evt[NUM_RINGS];
int unsigned sb_exp_derr[NUM_RINGS];
int unsigned sb_obs_derr[NUM_RINGS];
vtm_ring_state_e sb_want_state[NUM_RINGS];
longint sb_want_deadline[NUM_RINGS];  // 0: no expectation
vtm_ring_stat_t sb_prev[NUM_RINGS];
int unsigned sb_job_ctx[int unsigned];
jm_fetch_t sb_fx[NUM_QR][TB_SLOTS_MAX][$];
int unsigned sb_fx_ctx[NUM_QR][TB_SLOTS_MAX];
int sb_outst[CTX_LIMIT];
int unsigned sb_grp_eng[CTX_LIMIT];
int unsigned sb_grp_rec[CTX_LIMIT];
bit sb_grp_gen[CTX_LIMIT];
bit sb_grp_open[CTX_LIMIT];
vtm_dist_order_t sb_ord_q[$];
vtm_dist_order_t sb_cmd_q[$];
vtm_ctx_mask_t sb_prev_kill;
int unsigned sb_job_seq;
// Logs for the tests.
int unsigned tile_log_ring[$];
longint tile_log_cycle[$];
int unsigned sb_n_tiles;
int unsigned sb_n_fetch;
int unsigned sb_n_desc;
int unsigned sb_n_done;
int unsigned sb_n_halt;
int unsigned sb_n_start;
int unsigned sb_n_jobfail;
int unsigned sb_n_discard;

function automatic void sb_err(string msg);
  errors++;
  if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  if (errors == 31) $display("ERROR: further errors not printed");
endfunction

function automatic addr_t sb_ring_base(int r);
  return {ring_cfg[r].base, 6'b0};
endfunction

function automatic addr_t sb_desc_at(int r, int unsigned idx);
  return sb_ring_base(r) + addr_t'(64 * idx);
endfunction

function automatic void sb_reset();
  for (int r = 0; r < NUM_RINGS; r++) begin
    sb_fetch_idx[r] = 0;
    sb_cons_clr[r] = 0;
    sb_ring_starts[r] = 0;
    sb_fetch_stop[r] = 1'b1;
    sb_stop_by_cmd[r] = 1'b0;
    sb_stop_cycle[r] = 0;
    sb_desc_out[r] = 1'b0;
    sb_rx_err[r] = 1'b0;
    sb_buf_valid[r] = 1'b0;
    sb_halt_pend[r] = 1'b0;
    sb_halt_job[r] = 1'b0;
    sb_aborting[r] = 1'b0;
    sb_kill_ok[r] = 1'b0;
    sb_err_code[r] = ST_PENDING;
    sb_err_addr[r] = '0;
    sb_err_check[r] = 1'b1;
    sb_tiles[r].delete();
    sb_done[r].delete();
    sb_st_log[r].delete();
    sb_acks[r] = 0;
    sb_st_inflight[r] = 1'b0;
    sb_last_slot_ok[r] = 1'b0;
    sb_exp_done_evt[r] = 0;
    sb_obs_done_evt[r] = 0;
    sb_exp_err_evt[r] = 0;
    sb_obs_err_evt[r] = 0;
    sb_exp_derr[r] = 0;
    sb_obs_derr[r] = 0;
    sb_want_deadline[r] = 0;
    sb_prev[r] = '0;
  end
  for (int e = 0; e < NUM_QR; e++) begin
    for (int s = 0; s < TB_SLOTS_MAX; s++) sb_fx[e][s].delete();
  end
  for (int c = 0; c < CTX_LIMIT; c++) begin
    sb_outst[c] = 0;
    sb_grp_open[c] = 1'b0;
  end
  sb_ord_q.delete();
  sb_cmd_q.delete();
  sb_prev_kill = '0;
endfunction

initial begin
  sb_en = 1'b0;
  sb_job_seq = 0;
  sb_n_tiles = 0;
  sb_n_fetch = 0;
  sb_n_desc = 0;
  sb_n_done = 0;
  sb_n_halt = 0;
  sb_n_start = 0;
  sb_n_jobfail = 0;
  sb_n_discard = 0;
  sb_reset();
end

function automatic bit sb_legal(vtm_ring_state_e f, vtm_ring_state_e t);
  case (f)
    RING_IDLE: return t == RING_RUNNING;
    RING_RUNNING: return t == RING_DRAINING || t == RING_ABORTING || t == RING_HALTED;
    RING_DRAINING: return t == RING_ABORTING || t == RING_STOPPED || t == RING_HALTED;
    RING_ABORTING: return t == RING_STOPPED;
    RING_STOPPED: return t == RING_RUNNING;
    RING_HALTED: return t == RING_RUNNING;
    default: return 1'b0;
  endcase
endfunction

// A state that a test expects the ring to reach within `limit` cycles.
function automatic void sb_want(int r, vtm_ring_state_e s, int unsigned limit);
  sb_want_state[r] = s;
  sb_want_deadline[r] = cycle + limit;
endfunction

// ---------------------------------------------------------------------------------------------
// Per-cycle checks.
// ---------------------------------------------------------------------------------------------
function automatic void sb_ring_cmds();
  for (int r = 0; r < NUM_RINGS; r++) begin
    vtm_ring_cmd_t   c;
    vtm_ring_state_e s;
    c = ring_cmd[r];
    s = ring_stat[r].state;
    if (c != '0) sb_cmd_state[r] = s;
    if (c.idx_clr) begin
      sb_fetch_idx[r] = 0;
      sb_cons_clr[r]  = 3;
    end
    if (c.abort_req && (s == RING_RUNNING || s == RING_DRAINING) && !sb_halt_pend[r]) begin
      sb_aborting[r] = 1'b1;
      sb_kill_ok[r]  = 1'b1;
      if (!sb_fetch_stop[r]) sb_stop_cycle[r] = cycle;
      sb_fetch_stop[r]  = 1'b1;
      sb_stop_by_cmd[r] = 1'b1;
      sb_buf_valid[r]   = 1'b0;
      foreach (sb_done[r][i]) sb_done[r][i].status = ST_ABORTED;
      sb_want(r, RING_ABORTING, 3);
    end else if ((c.drain_req || c.enable_clr) && s == RING_RUNNING && !sb_halt_pend[r]) begin
      if (!sb_fetch_stop[r]) sb_stop_cycle[r] = cycle;
      sb_fetch_stop[r]  = 1'b1;
      sb_stop_by_cmd[r] = 1'b1;
      sb_buf_valid[r]   = 1'b0;
      sb_want(r, RING_DRAINING, 3);
    end
    if (c.enable_set && (s == RING_IDLE || s == RING_STOPPED || s == RING_HALTED)) begin
      sb_fetch_idx[r] = c.idx_clr ? 0 : ring_stat[r].cons;
      sb_fetch_stop[r] = 1'b0;
      sb_stop_by_cmd[r] = 1'b0;
      sb_buf_valid[r] = 1'b0;
      sb_aborting[r] = 1'b0;
      sb_kill_ok[r] = 1'b0;
      sb_last_slot_ok[r] = 1'b0;
      sb_want(r, RING_RUNNING, 3);
    end
  end
endfunction

function automatic void sb_desc_fetch();
  int r;
  addr_t a;
  if (!(fetch_valid && fetch_ready && fetch.dest == FETCH_DESC)) return;
  r = fetch.ring;
  sb_n_desc++;
  if (r >= NUM_RINGS) begin
    sb_err($sformatf("descriptor fetch for ring %0d", r));
    return;
  end
  if (sb_fetch_stop[r] && !(sb_stop_by_cmd[r] && cycle - sb_stop_cycle[r] <= 4)) begin
    sb_err($sformatf(
           "ring %0d: descriptor fetch at %h while it may not fetch (state %s)",
           r,
           fetch.addr,
           jm_state_name(
               ring_stat[r].state
           )
           ));
  end
  if (sb_desc_out[r]) sb_err($sformatf("ring %0d: second descriptor read outstanding", r));
  if (sb_fetch_idx[r] == ring_cfg[r].prod) begin
    sb_err($sformatf(
           "ring %0d: descriptor fetch at %h with the fetch pointer at PROD %0d",
           r,
           fetch.addr,
           ring_cfg[r].prod
           ));
  end
  a = sb_desc_at(r, sb_fetch_idx[r]);
  if (fetch.addr !== a || fetch.nbytes != 13'(DESC_BYTES)) begin
    sb_err($sformatf(
           "ring %0d: descriptor fetch at %h of %0d bytes, expected %h (index %0d)",
           r,
           fetch.addr,
           fetch.nbytes,
           a,
           sb_fetch_idx[r]
           ));
  end
  sb_fetch_idx[r] = (sb_fetch_idx[r] + 1) % ring_cfg[r].size;
  sb_desc_out[r] = 1'b1;
  sb_desc_addr[r] = fetch.addr;
  sb_rx_err[r] = 1'b0;
endfunction

function automatic void sb_desc_beats();
  int r;
  int unsigned wpb;
  if (!desc_valid) return;
  r   = desc_beat.ring;
  wpb = AXI_DW / 32;
  if (r >= NUM_RINGS || !sb_desc_out[r]) begin
    sb_err($sformatf("descriptor beat for ring %0d with no read outstanding", r));
    return;
  end
  for (int unsigned l = 0; l < wpb; l++) sb_rx_words[r][desc_beat.beat*wpb+l] = desc_data[32*l+:32];
  if (desc_beat.err) sb_rx_err[r] = 1'b1;
  if (desc_beat.last) begin
    vtm_status_e st;
    sb_desc_out[r] = 1'b0;
    if (!sb_fetch_stop[r]) begin
      st = sb_rx_err[r] ? ST_DESC_ERR : jm_check(sb_rx_words[r], K_MAX, MOD_MAX_I);
      if (st != ST_OK) begin
        sb_halt_pend[r] = 1'b1;
        sb_halt_job[r] = 1'b0;
        sb_halt_code[r] = st;
        sb_halt_addr[r] = sb_desc_addr[r];
        sb_fetch_stop[r] = 1'b1;
        sb_stop_by_cmd[r] = 1'b0;
        sb_exp_derr[r]++;
      end else begin
        if (sb_buf_valid[r]) sb_err($sformatf("ring %0d: descriptor while the buffer is full", r));
        sb_buf_valid[r] = 1'b1;
        sb_buf_addr[r]  = sb_desc_addr[r];
        sb_buf_words[r] = sb_rx_words[r];
      end
    end
  end
endfunction

function automatic void sb_starts();
  for (int r = 0; r < NUM_RINGS; r++) begin
    jm_done_t d;
    int unsigned c;
    jm_tile_t tq[$];
    if (dbg_evt[r].derr) begin
      sb_obs_derr[r]++;
      if (!sb_halt_pend[r] || dbg_evt[r].derr_status != sb_halt_code[r]) begin
        sb_err($sformatf(
               "ring %0d: descriptor error event %0d, expected %0d",
               r,
               dbg_evt[r].derr_status,
               sb_halt_pend[r] ? sb_halt_code[r] : 0
               ));
      end
    end
    if (!dbg_evt[r].start) continue;
    sb_n_start++;
    sb_ring_starts[r]++;
    c = dbg_evt[r].start_ctx;
    if (!sb_buf_valid[r]) begin
      sb_err($sformatf("ring %0d: job started in context %0d with no validated descriptor", r, c));
      continue;
    end
    if (c / 2 != r) sb_err($sformatf("ring %0d: job started in context %0d", r, c));
    if (sb_last_slot_ok[r] && (c % 2) == sb_last_slot[r]) begin
      sb_err($sformatf("ring %0d: two jobs in a row in slot %0d", r, c % 2));
    end
    sb_last_slot_ok[r] = 1'b1;
    sb_last_slot[r] = c % 2;
    if (dbg_evt[r].start_tag != sb_buf_words[r][DW_JOB_TAG][15:0]) begin
      sb_err($sformatf(
             "ring %0d: start tag %h, descriptor tag %h",
             r,
             dbg_evt[r].start_tag,
             sb_buf_words[r][DW_JOB_TAG][15:0]
             ));
    end
    d.job_id = sb_job_seq++;
    d.addr = sb_buf_addr[r];
    d.tag = sb_buf_words[r][DW_JOB_TAG];
    d.wb = sb_buf_words[r][DW_FLAGS][1];
    d.irq = sb_buf_words[r][DW_FLAGS][0];
    d.status = ST_OK;
    d.ctx = c;
    d.started = 1'b0;
    d.discard = 1'b0;
    sb_done[r].push_back(d);
    sb_job_ctx[d.job_id] = c;
    tq.delete();
    jm_tiles(sb_buf_words[r], llr_inv, d.job_id, tq);
    foreach (tq[i]) sb_tiles[r].push_back(tq[i]);
    sb_buf_valid[r] = 1'b0;
  end
endfunction

function automatic void sb_tile_cmds();
  int e;
  int r;
  int unsigned c;
  vtm_tile_hdr_t h;
  jm_tile_t t;
  string m;
  jm_fetch_t fq[$];
  e = -1;
  for (int i = 0; i < NUM_QR; i++) if (tb_valid[i] && tb_ready[i]) e = i;
  if (e < 0) return;
  sb_n_tiles++;
  h = tb_cmd.hdr;
  r = h.ring;
  c = h.ctx;
  tile_log_ring.push_back(r);
  tile_log_cycle.push_back(cycle);
  sb_cmd_q.push_back('{engine: QR_IDX_W'(e), kind: h.kind});
  if (r >= NUM_RINGS || sb_tiles[r].size() == 0) begin
    sb_err($sformatf(
           "tile command for ring %0d context %0d vector %0d: no tile expected", r, c, h.vec_first
           ));
    return;
  end
  t = sb_tiles[r].pop_front();
  m = "";
  if (c != sb_job_ctx[t.job_id]) m = {m, $sformatf(" ctx %0d/%0d", c, sb_job_ctx[t.job_id])};
  if (h.kind != t.kind) m = {m, $sformatf(" kind %0d/%0d", h.kind, t.kind)};
  if (h.nvec != t.nvec) m = {m, $sformatf(" nvec %0d/%0d", h.nvec, t.nvec)};
  if (h.vec_first != t.vec_first)
    m = {m, $sformatf(" vec_first %0d/%0d", h.vec_first, t.vec_first)};
  if (h.llr_addr !== t.llr_addr) m = {m, $sformatf(" llr_addr %h/%h", h.llr_addr, t.llr_addr)};
  if (h.llr_bytes != t.llr_bytes)
    m = {m, $sformatf(" llr_bytes %0d/%0d", h.llr_bytes, t.llr_bytes)};
  if (h.group_last != t.group_last)
    m = {m, $sformatf(" group_last %0d/%0d", h.group_last, t.group_last)};
  if (h.job_last != t.job_last) m = {m, $sformatf(" job_last %0d/%0d", h.job_last, t.job_last)};
  if (h.capture != t.capture) m = {m, $sformatf(" capture %0d/%0d", h.capture, t.capture)};
  if (h.params.nt != t.nt || h.params.nr != t.nr || h.params.modu != t.modu
      || h.params.k != t.k) begin
    m = {
      m,
      $sformatf(
          " nt/nr/mod/k %0d %0d %0d %0d / %0d %0d %0d %0d",
          h.params.nt,
          h.params.nr,
          h.params.modu,
          h.params.k,
          t.nt,
          t.nr,
          t.modu,
          t.k
      )
    };
  end
  if (h.params.scale != t.scale || h.params.clip != t.clip || h.params.llr_inv != t.llr_inv) begin
    m = {
      m,
      $sformatf(
          " scale/clip/inv %h %0d %0d / %h %0d %0d",
          h.params.scale,
          h.params.clip,
          h.params.llr_inv,
          t.scale,
          t.clip,
          t.llr_inv
      )
    };
  end
  if (tb_cmd.elems != t.elems) m = {m, $sformatf(" elems %0d/%0d", tb_cmd.elems, t.elems)};
  if (int'(tb_cmd.slot) >= SLOTS) m = {m, $sformatf(" slot %0d", tb_cmd.slot)};
  if (t.kind == TILE_H) begin
    if (c < CTX_LIMIT) begin
      sb_grp_eng[c]  = e;
      sb_grp_rec[c]  = h.rec;
      sb_grp_gen[c]  = h.rec_gen;
      sb_grp_open[c] = !t.group_last;
    end
    if (t.group_last && h.rec != 0) m = {m, $sformatf(" rec %0d in a single-tile group", h.rec)};
  end else if (c < CTX_LIMIT) begin
    if (!sb_grp_open[c] || e != int'(sb_grp_eng[c]) || h.rec != sb_grp_rec[c]
        || h.rec_gen != sb_grp_gen[c]) begin
      m = {
        m,
        $sformatf(
            " TILE_Y engine/rec/gen %0d %0d %0d, group %0d %0d %0d open %0d",
            e,
            h.rec,
            h.rec_gen,
            sb_grp_eng[c],
            sb_grp_rec[c],
            sb_grp_gen[c],
            sb_grp_open[c]
        )
      };
    end
    if (t.group_last) sb_grp_open[c] = 1'b0;
  end
  if (m != "") begin
    sb_err($sformatf(
           "ring %0d tile of job %0d vector %0d (got/expected):%s", r, t.job_id, t.vec_first, m));
  end
  foreach (sb_done[r][i]) if (sb_done[r][i].job_id == t.job_id) sb_done[r][i].started = 1'b1;
  if (c < CTX_LIMIT) sb_outst[c] += h.nvec;
  if (sb_fx[e][tb_cmd.slot].size() != 0) begin
    sb_err($sformatf(
           "engine %0d slot %0d: new tile before the fetches of the previous one", e, tb_cmd.slot));
    sb_fx[e][tb_cmd.slot].delete();
  end
  jm_fetches(t, fq);
  sb_fx[e][tb_cmd.slot] = fq;
  sb_fx_ctx[e][tb_cmd.slot] = c;
endfunction

function automatic void sb_tile_fetch();
  int e;
  int s;
  jm_fetch_t f;
  if (!(fetch_valid && fetch_ready && fetch.dest == FETCH_TILE)) return;
  sb_n_fetch++;
  e = fetch.engine;
  s = fetch.slot;
  if (e >= NUM_QR || sb_fx[e][s].size() == 0) begin
    sb_err($sformatf("tile fetch at %h for engine %0d slot %0d: none expected", fetch.addr, e, s));
    return;
  end
  f = sb_fx[e][s].pop_front();
  if (fetch.addr !== f.addr || fetch.nbytes != 13'(f.nbytes) || fetch.elem != TB_ELEM_W'(f.elem)
      || fetch.ctx != CTX_W'(sb_fx_ctx[e][s]) || fetch.ring != RING_W'(sb_fx_ctx[e][s] / 2)) begin
    sb_err($sformatf(
           {
             "tile fetch engine %0d slot %0d: addr %h nbytes %0d elem %0d ctx %0d",
             " ring %0d, expected %h %0d %0d %0d"
           },
           e,
           s,
           fetch.addr,
           fetch.nbytes,
           fetch.elem,
           fetch.ctx,
           fetch.ring,
           f.addr,
           f.nbytes,
           f.elem,
           sb_fx_ctx[e][s]
           ));
  end
endfunction

function automatic void sb_order();
  if (order_valid && order_ready) sb_ord_q.push_back(order);
  while (sb_ord_q.size() != 0 && sb_cmd_q.size() != 0) begin
    vtm_dist_order_t a;
    vtm_dist_order_t b;
    a = sb_ord_q.pop_front();
    b = sb_cmd_q.pop_front();
    if (a != b) begin
      sb_err($sformatf(
             "tile order entry engine %0d kind %0d, tile command engine %0d kind %0d",
             a.engine,
             a.kind,
             b.engine,
             b.kind
             ));
    end
  end
endfunction

// An error of an active job (H or y read, LLR write) or a failed status write: the first one
// of a ring that is not ABORTING sets the pending halt; the failing job takes the status (a
// failed status write leaves its job's status), later jobs of the ring are killed and
// discarded, the descriptor buffer is dropped and no descriptor is fetched any more.
function automatic void sb_job_error(int r, int c, vtm_status_e code, addr_t a);
  int f;
  if (r >= NUM_RINGS || sb_halt_pend[r] || sb_aborting[r]) return;
  sb_halt_pend[r] = 1'b1;
  sb_halt_job[r]  = 1'b1;
  sb_halt_code[r] = code;
  sb_halt_addr[r] = a;
  sb_kill_ok[r]   = 1'b1;
  if (!sb_fetch_stop[r]) sb_stop_cycle[r] = cycle;
  sb_fetch_stop[r] = 1'b1;
  sb_stop_by_cmd[r] = 1'b1;
  sb_buf_valid[r] = 1'b0;
  f = -1;
  foreach (sb_done[r][i]) begin
    if (f < 0 && (c < 0 ? i == 0 : int'(sb_done[r][i].ctx) == c)) f = i;
  end
  if (f < 0) begin
    sb_err($sformatf("ring %0d: error for context %0d, which holds no job", r, c));
    return;
  end
  sb_n_jobfail++;
  if (c >= 0) begin
    sb_done[r][f].status = code;
    sb_killed_job[sb_done[r][f].job_id] = 1'b1;
  end
  for (int i = f + 1; i < sb_done[r].size(); i++) begin
    sb_n_discard++;
    sb_done[r][i].discard = 1'b1;
    sb_killed_job[sb_done[r][i].job_id] = 1'b1;
  end
endfunction

function automatic void sb_retire_status();
  if (rde_valid) sb_job_error(rde.ctx / 2, rde.ctx, ST_RD_ERR, rde.addr);
  if (ret_valid && ret.err) sb_job_error(ret.ctx / 2, ret.ctx, ST_WR_ERR, ret.addr);
  if (ack_valid && ack.err && int'(ack.ring) < NUM_RINGS && sb_st_log[ack.ring].size() != 0) begin
    sb_job_error(ack.ring, -1, ST_WR_ERR, sb_st_log[ack.ring][$].addr);
  end
  if (ret_valid) begin
    sb_outst[ret.ctx] -= int'(ret.nvec);
    if (sb_outst[ret.ctx] < 0)
      sb_err($sformatf("context %0d: retired more than dispatched", ret.ctx));
  end
  if (st_valid && st_ready) begin
    int r;
    r = st.ring;
    if (r < NUM_RINGS) begin
      if (sb_st_inflight[r]) sb_err($sformatf("ring %0d: second status write in flight", r));
      sb_st_inflight[r] = 1'b1;
      sb_st_log[r].push_back(st);
    end
  end
  if (ack_valid && int'(ack.ring) < NUM_RINGS) begin
    sb_st_inflight[ack.ring] = 1'b0;
    sb_acks[ack.ring]++;
  end
endfunction

function automatic void sb_completion(int r);
  vtm_ring_stat_t p;
  vtm_ring_stat_t n;
  jm_done_t d;
  p = sb_prev[r];
  n = ring_stat[r];
  if (sb_cons_clr[r] != 0) begin
    // A SIZE write: CONS becomes 0 within two cycles, DONE_COUNT stays.
    if (n.done_count != p.done_count) sb_err($sformatf("ring %0d: DONE_COUNT changed by SIZE", r));
    if (n.cons == 0) sb_cons_clr[r] = 0;
    else begin
      sb_cons_clr[r]--;
      if (sb_cons_clr[r] == 0) begin
        sb_err($sformatf("ring %0d: CONS %0d after a SIZE write", r, n.cons));
      end
    end
    return;
  end
  if (n.cons == p.cons) begin
    if (n.done_count != p.done_count) begin
      sb_err($sformatf(
             "ring %0d: DONE_COUNT %0d -> %0d without CONS advancing", r, p.done_count, n.done_count
             ));
    end
    return;
  end
  sb_n_done++;
  if (n.cons != RING_IDX_W'((p.cons + 1) % ring_cfg[r].size)) begin
    sb_err($sformatf("ring %0d: CONS %0d -> %0d (SIZE %0d)", r, p.cons, n.cons, ring_cfg[r].size));
  end
  if (n.done_count != p.done_count + 1) begin
    sb_err($sformatf(
           "ring %0d: DONE_COUNT %0d -> %0d when CONS advanced", r, p.done_count, n.done_count));
  end
  if (sb_done[r].size() == 0) begin
    sb_err($sformatf("ring %0d: CONS advanced with no job in a context", r));
    return;
  end
  d = sb_done[r].pop_front();
  if (d.discard) begin
    sb_err($sformatf("ring %0d: job at %h completed, it should have been discarded", r, d.addr));
  end
  if (d.addr !== sb_desc_at(r, p.cons)) begin
    sb_err(
        $sformatf(
        "ring %0d: completed job at %h, CONS %0d is at %h", r, d.addr, p.cons, sb_desc_at(r, p.cons)
        ));
  end
  if (d.wb) begin
    if (sb_st_log[r].size() == 0 || sb_acks[r] == 0) begin
      sb_err($sformatf("ring %0d: job at %h completed without its answered status write", r, d.addr
             ));
    end else begin
      vtm_status_wr_t w;
      word_t exp;
      w = sb_st_log[r].pop_front();
      sb_acks[r]--;
      exp = {d.tag[15:0], 12'h000, 4'(d.status)};
      if (w.addr !== d.addr + 56 || w.data !== exp) begin
        sb_err($sformatf(
               "ring %0d: status write %h at %h, expected %h at %h",
               r,
               w.data,
               w.addr,
               exp,
               d.addr + 56
               ));
      end
    end
  end else if (sb_st_log[r].size() != 0) begin
    sb_err($sformatf("ring %0d: status write for job at %h without the write-back flag", r, d.addr
           ));
    sb_st_log[r].delete();
  end
  if (d.status == ST_OK && d.irq) sb_exp_done_evt[r]++;
  if (sb_outst[d.ctx] != 0) begin
    sb_err($sformatf(
           "ring %0d: job of context %0d completed with %0d vectors outstanding",
           r,
           d.ctx,
           sb_outst[d.ctx]
           ));
  end
  if (d.status != ST_OK) begin
    for (int i = sb_tiles[r].size() - 1; i >= 0; i--) begin
      if (sb_tiles[r][i].job_id == d.job_id) sb_tiles[r].delete(i);
    end
  end else begin
    foreach (sb_tiles[r][i]) begin
      if (sb_tiles[r][i].job_id == d.job_id) begin
        sb_err($sformatf(
               "ring %0d: job at %h completed before its tile at vector %0d",
               r,
               d.addr,
               sb_tiles[r][i].vec_first
               ));
        break;
      end
    end
  end
endfunction

function automatic void sb_state(int r);
  vtm_ring_state_e f;
  vtm_ring_state_e t;
  vtm_ring_stat_t  n;
  n = ring_stat[r];
  f = sb_prev[r].state;
  t = n.state;
  if (sb_want_deadline[r] != 0) begin
    if (t == sb_want_state[r]) sb_want_deadline[r] = 0;
    else if (cycle > sb_want_deadline[r]) begin
      sb_err($sformatf(
             "ring %0d: state %s, expected %s after the CTRL write",
             r,
             jm_state_name(
                 t
             ),
             jm_state_name(
                 sb_want_state[r]
             )
             ));
      sb_want_deadline[r] = 0;
    end
  end
  if (f != t) begin
    if (!sb_legal(f, t)) begin
      sb_err($sformatf(
             "ring %0d: state %s -> %s is not in the state table",
             r,
             jm_state_name(
                 f
             ),
             jm_state_name(
                 t
             )
             ));
    end
    if (t == RING_HALTED) begin
      sb_n_halt++;
      if (!sb_halt_pend[r]) begin
        sb_err($sformatf("ring %0d: HALTED with no error pending", r));
      end else begin
        sb_err_code[r] = sb_halt_code[r];
        sb_err_addr[r] = sb_halt_addr[r];
        if (!sb_halt_job[r] && sb_desc_at(r, n.cons) !== sb_halt_addr[r]) begin
          sb_err($sformatf(
                 "ring %0d: HALTED with CONS %0d, the failed descriptor is at %h",
                 r,
                 n.cons,
                 sb_halt_addr[r]
                 ));
        end
      end
      sb_halt_pend[r] = 1'b0;
      sb_exp_err_evt[r]++;
      sb_err_check[r] = 1'b1;
    end
    if (t == RING_STOPPED && f == RING_ABORTING) begin
      sb_err_code[r] = ST_ABORTED;
      sb_exp_err_evt[r]++;
      sb_err_check[r] = 1'b1;
      sb_tiles[r].delete();
    end
    if (t == RING_STOPPED || t == RING_HALTED) begin
      // Jobs killed after an older job's failure are discarded, with their tiles.
      for (int i = sb_done[r].size() - 1; i >= 0; i--) begin
        if (sb_done[r][i].discard) sb_done[r].delete(i);
      end
      for (int i = sb_tiles[r].size() - 1; i >= 0; i--) begin
        if (sb_killed_job.exists(sb_tiles[r][i].job_id)) sb_tiles[r].delete(i);
      end
      if (sb_done[r].size() != 0) begin
        sb_err($sformatf(
               "ring %0d: %s with %0d jobs not completed (first at %h)",
               r,
               jm_state_name(
                   t
               ),
               sb_done[r].size(),
               sb_done[r][0].addr
               ));
        sb_done[r].delete();
      end
      if (sb_tiles[r].size() != 0) begin
        sb_err($sformatf(
               "ring %0d: %s with %0d tiles not dispatched (first: vector %0d)",
               r,
               jm_state_name(
                   t
               ),
               sb_tiles[r].size(),
               sb_tiles[r][0].vec_first
               ));
        sb_tiles[r].delete();
      end
      if (sb_desc_out[r])
        sb_err($sformatf("ring %0d: %s with a descriptor read outstanding", r, jm_state_name(t)));
      sb_aborting[r] = 1'b0;
    end
    if (t == RING_RUNNING || t == RING_DRAINING || t == RING_ABORTING) sb_err_check[r] = 1'b0;
  end
  if (sb_err_check[r] && (n.err_code != sb_err_code[r] || n.err_addr !== sb_err_addr[r])) begin
    sb_err($sformatf(
           "ring %0d (%s): ERR_CODE %0d ERR_ADDR %h, expected %0d %h",
           r,
           jm_state_name(
               t
           ),
           n.err_code,
           n.err_addr,
           sb_err_code[r],
           sb_err_addr[r]
           ));
    sb_err_code[r] = n.err_code;
    sb_err_addr[r] = n.err_addr;
  end
endfunction

function automatic void sb_events();
  for (int r = 0; r < NUM_RINGS; r++) begin
    if (ring_evt[r].job_done) sb_obs_done_evt[r]++;
    if (ring_evt[r].job_err) sb_obs_err_evt[r]++;
  end
  for (int c = 0; c < CTX_LIMIT; c++) begin
    if (kill_mask[c] && !sb_prev_kill[c]) begin
      if (c >= 2 * NUM_RINGS || !sb_kill_ok[c/2]) begin
        sb_err($sformatf("kill mask bit %0d set with no kill of its ring", c));
      end
    end
    if (!kill_mask[c] && sb_prev_kill[c] && sb_outst[c] != 0) begin
      sb_err($sformatf("kill mask bit %0d cleared with %0d vectors outstanding", c, sb_outst[c]));
    end
  end
  sb_prev_kill = kill_mask;
endfunction

// +TRACE prints the fetch port, tile commands and order entries.
bit sb_trace;
initial sb_trace = $test$plusargs("TRACE");
always @(posedge clk) begin
  if (sb_trace && rst_n) begin
    if (fetch_valid && fetch_ready) begin
      $display("%0d fetch dest %0d addr %h n %0d ctx %0d ring %0d eng %0d slot %0d elem %0d",
               cycle, fetch.dest, fetch.addr, fetch.nbytes, fetch.ctx, fetch.ring, fetch.engine,
               fetch.slot, fetch.elem);
    end
    for (int e = 0; e < NUM_QR; e++) begin
      if (tb_valid[e] && tb_ready[e]) begin
        $display("%0d tile eng %0d slot %0d ring %0d ctx %0d kind %0d v %0d n %0d elems %0d",
                 cycle, e, tb_cmd.slot, tb_cmd.hdr.ring, tb_cmd.hdr.ctx, tb_cmd.hdr.kind,
                 tb_cmd.hdr.vec_first, tb_cmd.hdr.nvec, tb_cmd.elems);
      end
    end
    for (int e = 0; e < NUM_QR; e++) begin
      if (slot_free[e]) $display("%0d slot free eng %0d slot %0d", cycle, e, slot_free_slot[e]);
    end
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    sb_reset();
    sb_en <= 1'b1;
  end else if (sb_en) begin
    sb_ring_cmds();
    sb_desc_fetch();
    sb_desc_beats();
    sb_starts();
    sb_tile_cmds();
    sb_tile_fetch();
    sb_order();
    sb_retire_status();
    for (int r = 0; r < NUM_RINGS; r++) begin
      sb_completion(r);
      sb_state(r);
      sb_prev[r] = ring_stat[r];
    end
    sb_events();
  end
end

// Event counts and leftovers, at a point where the tests expect everything to have settled.
function automatic void sb_check_counts(string where);
  for (int r = 0; r < NUM_RINGS; r++) begin
    if (sb_obs_done_evt[r] != sb_exp_done_evt[r] || sb_obs_err_evt[r] != sb_exp_err_evt[r]) begin
      sb_err($sformatf(
             "%s: ring %0d: %0d JOB_DONE and %0d JOB_ERR events, expected %0d and %0d",
             where,
             r,
             sb_obs_done_evt[r],
             sb_obs_err_evt[r],
             sb_exp_done_evt[r],
             sb_exp_err_evt[r]
             ));
      sb_obs_done_evt[r] = sb_exp_done_evt[r];
      sb_obs_err_evt[r]  = sb_exp_err_evt[r];
    end
    if (sb_obs_derr[r] != sb_exp_derr[r]) begin
      sb_err($sformatf(
             "%s: ring %0d: %0d descriptor error events, expected %0d",
             where,
             r,
             sb_obs_derr[r],
             sb_exp_derr[r]
             ));
      sb_obs_derr[r] = sb_exp_derr[r];
    end
    if (sb_want_deadline[r] != 0) begin
      sb_err($sformatf(
             "%s: ring %0d: state %s still awaited", where, r, jm_state_name(sb_want_state[r])));
    end
  end
endfunction
