// wrdma_scoreboard: reference model of the write DMA's results and their checks.
// Reference (memory formats chapter, "LLRs"; interfaces chapter, vtm_wr_vec_t, vtm_retire_t,
// vtm_status_wr_t, vtm_status_ack_t, vtm_ctx_mask_t; unit page, contract): byte b of a vector
// belongs at llr_addr + b for b < llr_bytes, its value llr[b]; a status word's four bytes at
// addr .. addr + 3, little endian; every other byte of memory keeps its initial value.
// Kill classification of a vector at its handshake: tag.killed, or the context's kill-mask bit
// set for at least KILL_MARGIN cycles, makes it killed (must not be written); a bit that rose
// or fell less than KILL_MARGIN cycles before, or a bit that rose while the vector was accepted
// but not yet written, leaves it open (written whole or not at all); otherwise it is live (must
// be written whole).
// Checks: each strobed byte belongs to an accepted, not killed vector or an accepted status
// write, has its value and is written once; a burst carries one context's LLR bytes or one
// status word, and its bytes are contiguous; a status burst is one beat with exactly the four
// bytes. Each LLR burst is retired once, in AW order, after its B: {ctx, nvec = vectors whose
// last byte it carries, err = BRESP SLVERR or DECERR, addr = AWADDR when err}, and each vector it
// counts is then completely written with all its bursts answered (a burst with no vector end and
// an OKAY response may go without a retire). Every other retire is a killed vector's {ctx, nvec
// 1, err 0}; per context their number equals the vectors never written. Each status write is
// acknowledged {ring, err} in the cycle after its B. At the end the memory is compared byte for
// byte over every LLR area and status word with 64 and 8 bytes around them, and every byte the
// memory holds as written is checked to belong to a written vector or status word.
class wrdma_scoreboard;
  wrdma_cfg cfg;
  wrdma_mem mem;

  wrdma_vec vecs[$];
  wrdma_status sts[$];
  wrdma_job jobs[$];
  int unsigned owner[bit [AXI_AW-1:0]];  // vector id * 64 + byte index
  int unsigned st_owner[bit [AXI_AW-1:0]];  // status id * 4 + byte index
  wrdma_burst bursts[$];  // AW order
  int unsigned ret_head;  // no unretired LLR burst before this index
  wrdma_burst ack_q[$];  // status bursts answered, waiting for their acknowledge
  bit mask_on[CTX_LIMIT];
  bit mask_clr_seen[CTX_LIMIT];
  longint unsigned t_mask_set[CTX_LIMIT];
  longint unsigned t_mask_clr[CTX_LIMIT];
  int unsigned kill_ret[CTX_LIMIT];
  int unsigned kill_cand[CTX_LIMIT];  // accepted, not live, nothing landed
  longint unsigned t_last_llr_ret;

  // Statistics
  int unsigned n_ret_burst;
  int unsigned n_ret_zero;
  int unsigned n_ret_err;
  int unsigned n_ret_kill;
  int unsigned n_acks;
  int unsigned n_ack_err;
  int unsigned n_ack_early;  // acknowledge while an older LLR burst had not retired
  int unsigned n_killed_tag;
  int unsigned n_killed_mask;
  int unsigned n_ambig;
  int unsigned n_ambig_written;
  int unsigned n_written;
  int unsigned n_status_between;  // status bursts with LLR bursts of the same time around them
  int unsigned n_cont_resume;  // bursts that start inside the beat the previous one ended in

  function new(wrdma_cfg cfg_i, wrdma_mem mem_i);
    cfg = cfg_i;
    mem = mem_i;
  endfunction

  function void on_mask(int unsigned c, bit set, longint unsigned now);
    if (set) begin
      mask_on[c] = 1'b1;
      t_mask_set[c] = now;
      // Vectors of the context not yet written may still be in the unit before its kill
      // filter: they may now be killed.
      foreach (vecs[i]) begin
        if (vecs[i].ctx == c && vecs[i].state == WV_LIVE && vecs[i].landed == 0 &&
            vecs[i].job != null && !vecs[i].job.completed) begin
          vecs[i].state = WV_AMBIG;
          kill_cand[c]++;
          n_ambig++;
        end
      end
    end else begin
      mask_on[c] = 1'b0;
      mask_clr_seen[c] = 1'b1;
      t_mask_clr[c] = now;
    end
  endfunction

  function void on_vec(wrdma_vec v, longint unsigned now);
    int unsigned c;
    c = v.ctx;
    v.accepted = 1'b1;
    v.t_acc = now;
    if (v.tag_killed) begin
      v.state = WV_KILLED;
      n_killed_tag++;
    end else if (mask_on[c]) begin
      v.state = (now >= t_mask_set[c] + KILL_MARGIN) ? WV_KILLED : WV_AMBIG;
      if (v.state == WV_KILLED) n_killed_mask++;
      else n_ambig++;
    end else if (mask_clr_seen[c] && now < t_mask_clr[c] + KILL_MARGIN) begin
      v.state = WV_AMBIG;
      n_ambig++;
    end else begin
      v.state = WV_LIVE;
    end
    if (v.state != WV_LIVE) kill_cand[c]++;
    v.id = vecs.size();
    vecs.push_back(v);
    for (int unsigned b = 0; b < v.nbytes; b++) begin
      bit [AXI_AW-1:0] a;
      a = v.addr + AXI_AW'(b);
      if (owner.exists(a) || st_owner.exists(a))
        vtm_tb_report::error($sformatf("testbench: address 0x%010h given twice", a));
      owner[a] = v.id * 64 + b;
    end
  endfunction

  function void on_status(wrdma_status s, longint unsigned now);
    s.accepted = 1'b1;
    s.t_acc = now;
    s.id = sts.size();
    sts.push_back(s);
    for (int unsigned b = 0; b < 4; b++) begin
      bit [AXI_AW-1:0] a;
      a = s.addr + AXI_AW'(b);
      if (owner.exists(a) || st_owner.exists(a))
        vtm_tb_report::error($sformatf("testbench: address 0x%010h given twice", a));
      st_owner[a] = s.id * 4 + b;
    end
  endfunction

  function void on_aw(wrdma_burst b, longint unsigned now);
    b.lo = '1;
    b.hi = '0;
    bursts.push_back(b);
  endfunction

  function void set_kind(wrdma_burst b, int kind, int unsigned ctx, longint unsigned now);
    if (b.kind == WB_NONE) begin
      b.kind = kind;
      b.ctx  = ctx;
    end else if (b.kind != kind || b.ctx != ctx) begin
      vtm_tb_report::error($sformatf(
                           "cycle %0d: %s mixes bytes of %s %0d with those of its first item",
                           now,
                           b.sprint(),
                           kind == WB_STATUS ? "status ring" : "context",
                           ctx
                           ));
    end
  endfunction

  function void on_byte(wrdma_burst b, bit [AXI_AW-1:0] a, bit [7:0] val, longint unsigned now);
    vtm_tb_report::checks++;
    if (a < b.lo) b.lo = a;
    if (a > b.hi) b.hi = a;
    b.nbytes++;
    if (owner.exists(a)) begin
      wrdma_vec v;
      int unsigned k;
      v = vecs[owner[a]/64];
      k = owner[a] % 64;
      set_kind(b, WB_LLR, v.ctx, now);
      if (v.state == WV_KILLED) begin
        vtm_tb_report::error(
            $sformatf(
            "cycle %0d: %s written by %s, the vector was killed", now, v.sprint(), b.sprint()));
      end
      if (v.landed_mask[k]) begin
        vtm_tb_report::error(
            $sformatf(
            "cycle %0d: byte %0d of %s written again by %s", now, k, v.sprint(), b.sprint()));
        return;
      end
      if (val != v.llr[k]) begin
        vtm_tb_report::error($sformatf(
                             "cycle %0d: byte %0d of %s: 0x%02h, expected 0x%02h (%s)",
                             now,
                             k,
                             v.sprint(),
                             val,
                             v.llr[k],
                             b.sprint()
                             ));
      end
      if (v.landed == 0 && v.state == WV_AMBIG) kill_cand[v.ctx]--;
      v.landed_mask[k] = 1'b1;
      v.landed++;
      if (v.bursts.size() == 0 || v.bursts[$] != b) v.bursts.push_back(b);
      if (k == v.nbytes - 1) begin
        b.nvec_exp++;
        b.last_vecs.push_back(v);
      end
    end else if (st_owner.exists(a)) begin
      wrdma_status s;
      int unsigned k;
      s = sts[st_owner[a]/4];
      k = st_owner[a] % 4;
      set_kind(b, WB_STATUS, s.ring, now);
      if (b.st == null) b.st = s;
      else if (b.st != s)
        vtm_tb_report::error($sformatf("cycle %0d: %s holds two status words", now, b.sprint()));
      if (s.landed_mask[k]) begin
        vtm_tb_report::error($sformatf("cycle %0d: byte %0d of %s written again", now, k, s.sprint()
                             ));
        return;
      end
      if (val != s.data[8*k+:8]) begin
        vtm_tb_report::error($sformatf(
                             "cycle %0d: byte %0d of %s: 0x%02h, expected 0x%02h",
                             now,
                             k,
                             s.sprint(),
                             val,
                             s.data[8*k+:8]
                             ));
      end
      s.landed_mask[k] = 1'b1;
      s.landed++;
      s.burst = b;
    end else begin
      vtm_tb_report::error(
          $sformatf(
          "cycle %0d: %s writes 0x%010h (0x%02h): no vector or status byte", now, b.sprint(), a, val
          ));
    end
  endfunction

  function void on_wlast(wrdma_burst b, longint unsigned now);
    int i;
    vtm_tb_report::check(b.nbytes == int'(b.hi - b.lo) + 1, $sformatf(
                         "cycle %0d: %s strobes %0d bytes in 0x%010h..0x%010h: not contiguous",
                         now,
                         b.sprint(),
                         b.nbytes,
                         b.lo,
                         b.hi
                         ));
    if (b.kind == WB_STATUS) begin
      vtm_tb_report::check(
          b.len == 0 && b.nbytes == 4 && b.st.landed == 4, $sformatf(
          "cycle %0d: status write %s is not one beat with exactly its 4 bytes", now, b.sprint()));
    end
    // A burst that starts in the beat where the previous burst of the context ended.
    i = bursts.size() - 1;
    while (i >= 0 && bursts[i] != b) i--;
    for (int j = i - 1; j >= 0 && j >= i - 4; j--) begin
      if (bursts[j].kind == WB_LLR && b.kind == WB_LLR && bursts[j].ctx == b.ctx &&
          bursts[j].end_addr(
              cfg.beat_bytes
          ) == b.addr + AXI_AW'(cfg.beat_bytes)) begin
        n_cont_resume++;
        break;
      end
    end
  endfunction

  function void on_b(wrdma_burst b, longint unsigned now);
    if (b.kind == WB_STATUS) ack_q.push_back(b);
  endfunction

  function bit burst_matches(wrdma_burst b, vtm_retire_t r);
    return r.ctx == CTX_W'(b.ctx) && int'(r.nvec) == b.nvec_exp && r.err == b.err &&
        (!b.err || r.addr == b.addr);
  endfunction

  function void retire_burst(wrdma_burst b, longint unsigned now);
    b.retired = 1'b1;
    b.t_ret = now;
    t_last_llr_ret = now;
    n_ret_burst++;
    if (b.nvec_exp == 0) n_ret_zero++;
    if (b.err) n_ret_err++;
    foreach (b.last_vecs[i]) begin
      wrdma_vec v;
      v = b.last_vecs[i];
      vtm_tb_report::check(v.landed == v.nbytes, $sformatf(
                           "cycle %0d: %s retired by %s with %0d of its bytes written",
                           now,
                           v.sprint(),
                           b.sprint(),
                           v.landed
                           ));
      foreach (v.bursts[k]) begin
        vtm_tb_report::check(v.bursts[k].b_done && v.bursts[k].t_b < now, $sformatf(
                             "cycle %0d: %s retired before %s that holds its bytes was answered",
                             now,
                             v.sprint(),
                             v.bursts[k].sprint()
                             ));
      end
    end
  endfunction

  function void on_retire(vtm_retire_t r, longint unsigned now);
    int unsigned i;
    int hit;
    wrdma_burst h;
    vtm_tb_report::checks++;
    hit = -1;
    h   = null;
    // The oldest answered LLR bursts, in AW order; one with no vector end and OKAY may be passed.
    for (i = ret_head; i < bursts.size(); i++) begin
      wrdma_burst b;
      b = bursts[i];
      if (b.retired || b.kind == WB_STATUS) continue;
      if (b.kind == WB_NONE || !b.b_done || b.t_b >= now) break;
      if (h == null) h = b;
      if (burst_matches(b, r)) begin
        hit = i;
        break;
      end
      if (b.nvec_exp != 0 || b.err) break;
    end
    if (hit >= 0) begin
      for (i = ret_head; i < hit; i++) begin
        if (!bursts[i].retired && bursts[i].kind == WB_LLR) begin
          bursts[i].retired = 1'b1;
          bursts[i].t_ret   = now;
        end
      end
      retire_burst(bursts[hit], now);
    end else if (r.nvec == 1 && !r.err && kill_ret[r.ctx] < kill_cand[r.ctx]) begin
      kill_ret[r.ctx]++;
      n_ret_kill++;
    end else begin
      vtm_tb_report::error($sformatf(
                           "cycle %0d: retire {ctx %0d, nvec %0d, addr 0x%010h, err %0b}",
                           now,
                           r.ctx,
                           r.nvec,
                           r.addr,
                           r.err
                           ));
      vtm_tb_report::info($sformatf(
                          "  not the oldest answered LLR burst (%s) nor killed (%0d of %0d)",
                          h == null ? "none" : h.sprint(),
                          kill_ret[r.ctx],
                          kill_cand[r.ctx]
                          ));
    end
    while (ret_head < bursts.size() && (bursts[ret_head].retired ||
                                        (bursts[ret_head].kind == WB_STATUS &&
                                         bursts[ret_head].b_done)))
    ret_head++;
  endfunction

  function void on_ack(vtm_status_ack_t a, longint unsigned now);
    wrdma_burst b;
    vtm_tb_report::checks++;
    if (ack_q.size() == 0) begin
      vtm_tb_report::error(
          $sformatf("cycle %0d: acknowledge {ring %0d, err %0b}, no status B", now, a.ring, a.err));
      return;
    end
    b = ack_q.pop_front();
    vtm_tb_report::check(now == b.t_b + 1, $sformatf(
                         "cycle %0d: acknowledge of %s, its B in cycle %0d: not the next cycle",
                         now,
                         b.sprint(),
                         b.t_b
                         ));
    vtm_tb_report::check(a.ring == RING_W'(b.st.ring) && a.err == b.err, $sformatf(
                         "cycle %0d: acknowledge {ring %0d, err %0b} for %s, expected {%0d, %0b}",
                         now,
                         a.ring,
                         a.err,
                         b.st.sprint(),
                         b.st.ring,
                         b.err
                         ));
    if (b.st.acked) vtm_tb_report::error($sformatf("%s acknowledged twice", b.st.sprint()));
    b.st.acked   = 1'b1;
    b.st.ack_err = a.err;
    n_acks++;
    if (a.err) n_ack_err++;
    for (int unsigned i = ret_head; i < bursts.size() && bursts[i] != b; i++) begin
      if (bursts[i].kind == WB_LLR && !bursts[i].retired) begin
        n_ack_early++;
        break;
      end
    end
  endfunction

  // Every cycle: an acknowledge that is late, an answered burst that does not retire within
  // RET_LAT_MAX cycles of its B and the B of every older burst (status bursts included) and the
  // last LLR retire.
  function void cycle(longint unsigned now);
    longint unsigned t0;
    while (ack_q.size() > 0 && ack_q[0].t_b + 1 < now) begin
      vtm_tb_report::error($sformatf(
                           "cycle %0d: no acknowledge in the cycle after B of %s (%s)",
                           now,
                           ack_q[0].sprint(),
                           ack_q[0].st.sprint()
                           ));
      ack_q[0].st.acked = 1'b1;
      void'(ack_q.pop_front());
    end
    t0 = t_last_llr_ret;
    for (int unsigned i = ret_head; i < bursts.size(); i++) begin
      wrdma_burst b;
      b = bursts[i];
      if (b.retired) continue;
      if (!b.b_done) break;
      if (b.t_b > t0) t0 = b.t_b;
      // A status burst leaves the table in order too: it holds the LLR bursts behind it until
      // its own B.
      if (b.kind == WB_STATUS) continue;
      if (now > t0 + RET_LAT_MAX) begin
        if (b.nvec_exp != 0 || b.err) begin
          vtm_tb_report::error($sformatf(
                               "cycle %0d: %s answered in cycle %0d, oldest since, not retired",
                               now,
                               b.sprint(),
                               b.t_b
                               ));
          if ($test$plusargs("VERBOSE")) begin
            int k0;
            k0 = (int'(i) > 12) ? int'(i) - 12 : 0;
            for (int k = k0; k <= int'(i) + 2 && k < bursts.size(); k++)
            $display(
                "    %s aw %0d wlast %0d b %0d ret %0b@%0d",
                bursts[k].sprint(),
                bursts[k].t_aw,
                bursts[k].t_wlast,
                bursts[k].t_b,
                bursts[k].retired,
                bursts[k].t_ret
            );
          end
        end
        b.retired = 1'b1;
        continue;
      end
      break;
    end
  endfunction

  function bit expected_byte(bit [AXI_AW-1:0] a, output bit [7:0] v);
    if (owner.exists(a)) begin
      wrdma_vec x;
      x = vecs[owner[a]/64];
      if (x.landed != 0) begin
        v = x.llr[owner[a]%64];
        return 1'b1;
      end
    end else if (st_owner.exists(a)) begin
      v = sts[st_owner[a]/4].data[8*(st_owner[a]%4)+:8];
      return 1'b1;
    end
    v = mem.init_byte(a);
    return 1'b0;
  endfunction

  function void compare_range(bit [AXI_AW-1:0] lo, bit [AXI_AW-1:0] hi, string what);
    bit [7:0] e;
    int unsigned bad;
    bad = 0;
    for (bit [AXI_AW-1:0] a = lo; a < hi; a++) begin
      void'(expected_byte(a, e));
      vtm_tb_report::checks++;
      if (mem.read(a) != e) begin
        bad++;
        if (bad <= 4) begin
          vtm_tb_report::error(
              $sformatf("memory 0x%010h (%s): 0x%02h, expected 0x%02h", a, what, mem.read(a), e));
        end
      end
    end
    if (bad > 4) vtm_tb_report::error($sformatf("%s: %0d bytes differ", what, bad));
  endfunction

  function void final_check();
    int unsigned unwritten[CTX_LIMIT];
    bit [7:0] e;
    foreach (vecs[i]) begin
      wrdma_vec v;
      v = vecs[i];
      vtm_tb_report::check(v.landed == 0 || v.landed == v.nbytes, $sformatf(
                           "%s: %0d of its bytes written", v.sprint(), v.landed));
      if (v.state == WV_LIVE)
        vtm_tb_report::check(v.landed == v.nbytes, $sformatf(
                             "%s: live vector not written", v.sprint()));
      if (v.landed == 0) unwritten[v.ctx]++;
      else n_written++;
      if (v.state == WV_AMBIG && v.landed != 0) n_ambig_written++;
    end
    for (int c = 0; c < CTX_LIMIT; c++) begin
      vtm_tb_report::check(kill_ret[c] == unwritten[c], $sformatf(
                           "context %0d: %0d killed-vector retires for %0d vectors not written",
                           c,
                           kill_ret[c],
                           unwritten[c]
                           ));
    end
    foreach (bursts[i]) begin
      wrdma_burst b;
      b = bursts[i];
      vtm_tb_report::check(b.w_done && b.b_done, $sformatf("%s never completed", b.sprint()));
      if (b.kind == WB_LLR && (b.nvec_exp != 0 || b.err))
        vtm_tb_report::check(b.retired, $sformatf("%s never retired", b.sprint()));
    end
    foreach (sts[i]) begin
      vtm_tb_report::check(
          sts[i].landed == 4 && sts[i].acked, $sformatf(
          "%s: %0d bytes written, acknowledged %0b", sts[i].sprint(), sts[i].landed, sts[i].acked));
    end
    // Byte-for-byte comparison of the memory around everything the unit was given.
    foreach (jobs[i]) begin
      bit [AXI_AW-1:0] e_end;
      e_end = jobs[i].base + AXI_AW'(jobs[i].dispatched * jobs[i].nbytes);
      compare_range(jobs[i].base - 64, e_end + 64, jobs[i].sprint());
    end
    foreach (sts[i]) compare_range(sts[i].addr - 8, sts[i].addr + 12, sts[i].sprint());
    // Every byte the memory holds as written belongs to a written vector or status word.
    foreach (mem.data[a]) begin
      vtm_tb_report::check(
          expected_byte(a, e), $sformatf(
          "memory 0x%010h was written (0x%02h) but belongs to nothing written", a, mem.data[a]));
    end
  endfunction
endclass
