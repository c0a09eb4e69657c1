// lane_item: one vector for the lane: sizes, LLR parameters, R and z codes (the reference
// model's int layout), tag, and the expected result from vtm_model_detect.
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
  // Kill-mask observations of the scoreboard while the vector is in the lane.
  bit kill_seen;  // the context's kill-mask bit was high on some cycle
  bit kill_always = 1'b1;  // ... and on every cycle
  longint unsigned sent_cycle;

  function int unsigned mbits();
    return 2 * (modu + 1);
  endfunction

  // Runs the reference model; returns its status (0 on success).
  function int predict();
    return vtm_model_detect(nt, modu, k, scale, clip, int'(llr_inv), r, z, exp_llr, exp_surv,
                            exp_counts);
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
