// lane_item: one vector for the lane: sizes, LLR parameters, R and z codes (the reference
// model's int layout), tag, the expected result from vtm_model_detect (LLRs, survivor list,
// counters) and from vtm_model_detect_levels (the path lists of every level), its lane-local
// number, and what the scoreboard saw of it (FIFO pop and output cycles, chosen DPs).
class lane_item;
  int unsigned nt;
  int unsigned modu;
  int unsigned k;
  int unsigned scale;
  int unsigned clip;
  bit llr_inv;
  int r[R_INTS];
  int z[Z_INTS];
  vtm_vec_tag_t tag;
  string kind;
  // Expected values.
  int exp_llr[LLR_PER_VEC_MAX];
  int exp_surv[SURV_INTS];
  int exp_counts[2];
  // Expected path lists of every level (layout of vtm_model_detect_levels): K_l, |K_l|, DP_l,
  // |DP_l|, the last-level expansion and its length.
  int exp_kb[LV_KB_INTS];
  int exp_kb_cnt[LEVELS_MAX];
  int exp_dp[LV_DP_INTS];
  int exp_dp_cnt[LEVELS_MAX];
  int exp_lexp[LV_EXP_INTS];
  int exp_lexp_cnt;
  // Lane-local vector number (vid): the lane numbers the vectors it pops, from 0 after reset,
  // and pops them in the order they were sent.
  int unsigned vid;
  // Kill-mask observations of the scoreboard while the vector is in the lane.
  bit kill_seen;  // the context's kill-mask bit was high on some cycle
  bit kill_always = 1'b1;  // ... and on every cycle
  longint unsigned sent_cycle;
  longint unsigned pop_cycle;
  longint unsigned out_cycle;
  int unsigned n_cdp;  // chosen DPs seen at the DP unit's output
  int unsigned n_cdp_xfers;  // transfers (cycles) they took there

  function int unsigned mbits();
    return 2 * (modu + 1);
  endfunction

  // Runs the reference model; returns its status (0 on success).
  function int predict();
    return vtm_model_detect(nt, modu, k, scale, clip, int'(llr_inv), r, z, exp_llr, exp_surv,
                            exp_counts);
  endfunction

  // Runs vtm_model_detect_levels; returns its status (0 on success).
  function int predict_levels();
    return vtm_model_detect_levels(nt, modu, k, r, z, exp_kb, exp_kb_cnt, exp_dp, exp_dp_cnt,
                                   exp_lexp, exp_lexp_cnt);
  endfunction

  // Level 1 .. 2 NT_MAX - 1 of this vector at level stage st (index of vtm_kb_level's ST); 0 or
  // below where the vector passes the stage.
  function int level_at(int unsigned st);
    return int'(st) + 1 - 2 * (NT_MAX - int'(nt));
  endfunction

  // Word w of path e of level l's K-Best list (dp = 0) or DP list (dp = 1) in the model's
  // layout: the symbol of level w + 1 for w < 2 NT_MAX, the PED at w = SURV_STRIDE - 1.
  function int exp_path_word(bit dp, int l, int e, int w);
    if (dp) return exp_dp[((l-1)*DP_LEVEL_MAX+e)*SURV_STRIDE+w];
    return exp_kb[((l-1)*K_LIMIT+e)*SURV_STRIDE+w];
  endfunction

  // Expected symbol of layer j, real (re = 1) or imaginary part, of that path: the imaginary
  // part is decided at level 2 (NT-1-j) + 1, the real part at the level after; 0 for a layer
  // at or above NT and for a level the path has not reached (the model writes 0 there).
  function int exp_path_sym(bit dp, int l, int e, int j, bit re);
    if (j >= int'(nt)) return 0;
    return exp_path_word(dp, l, e, 2 * (int'(nt) - 1 - j) + (re ? 1 : 0));
  endfunction

  function vtm_lane_in_t pack();
    vtm_lane_in_t v;
    v = '0;
    v.tag = tag;
    v.params.nt = NT_W'(nt);
    v.params.nr = NR_W'(NR_MAX);
    v.params.modu = vtm_mod_e'(modu);
    v.params.k = K_W'(k);
    v.params.scale = LLR_SCALE_W'(scale);
    v.params.clip = LLR_CLIP_W'(clip);
    v.params.llr_inv = llr_inv;
    for (int i = 0; i < NT_MAX; i++) begin
      for (int j = 0; j < NT_MAX; j++) begin
        v.r[i][j].re = RZ_W'(r[(i*NT_MAX+j)*2]);
        v.r[i][j].im = RZ_W'(r[(i*NT_MAX+j)*2+1]);
      end
      v.z[i].re = RZ_W'(z[2*i]);
      v.z[i].im = RZ_W'(z[2*i+1]);
    end
    return v;
  endfunction

  // Number of model survivor entries with the same PED as the entry before them.
  function int unsigned surv_ties();
    int unsigned n;
    n = 0;
    for (int e = 1; e < int'(K_LIMIT); e++) begin
      if (exp_surv[e*SURV_STRIDE] != 0 && exp_surv[e*SURV_STRIDE+SURV_STRIDE-1] ==
          exp_surv[(e-1)*SURV_STRIDE+SURV_STRIDE-1])
        n++;
    end
    return n;
  endfunction

  // R and z codes of the used entries, for a reproducer.
  function string sprint_rz();
    string s;
    s = "r=";
    for (int i = 0; i < int'(nt); i++) begin
      for (int j = i; j < int'(nt); j++) begin
        s = {s, $sformatf("[%0d][%0d]=(%0d,%0d) ", i, j, r[(i*NT_MAX+j)*2], r[(i*NT_MAX+j)*2+1])};
      end
    end
    s = {s, "z="};
    for (int i = 0; i < int'(nt); i++) s = {s, $sformatf("(%0d,%0d) ", z[2*i], z[2*i+1])};
    return s;
  endfunction

  function string sprint();
    return $sformatf(
        "seq=%0d nt=%0d mod=%0d k=%0d scale=%0d clip=%0d inv=%0d %s",
        tag.seq,
        nt,
        modu,
        k,
        scale,
        clip,
        llr_inv,
        kind
    );
  endfunction
endclass
