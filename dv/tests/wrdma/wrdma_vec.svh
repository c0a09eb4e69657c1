// wrdma_vec: one vector as the output reorder hands it to the write DMA (vtm_wr_vec_t), and
// its state in the scoreboard: kill classification, bytes landed in memory, bursts that
// carried them, retire.
class wrdma_vec;
  int unsigned id;
  wrdma_job job;
  int unsigned ctx;
  int unsigned ring;
  int unsigned seq;
  int unsigned vec_index;
  bit [AXI_AW-1:0] addr;
  int unsigned nbytes;
  bit [7:0] llr[LLR_PER_VEC_MAX];
  bit job_last;
  bit tag_killed;
  bit capture;
  // Scoreboard state
  bit accepted;
  longint unsigned t_acc;
  int state;  // WV_LIVE, WV_AMBIG or WV_KILLED
  int unsigned landed;
  bit [LLR_PER_VEC_MAX-1:0] landed_mask;
  wrdma_burst bursts[$];

  function vtm_wr_vec_t pack();
    vtm_wr_vec_t v;
    v = '0;
    v.tag.ctx = CTX_W'(ctx);
    v.tag.ring = RING_W'(ring);
    v.tag.seq = SEQ_W'(seq);
    v.tag.vec_index = VCOUNT_W'(vec_index);
    v.tag.llr_addr = addr;
    v.tag.llr_bytes = LLR_BYTES_W'(nbytes);
    v.tag.job_last = job_last;
    v.tag.killed = tag_killed;
    v.tag.capture = capture;
    // Bytes at and above llr_bytes are 0, as the lane drives them.
    for (int unsigned b = 0; b < nbytes; b++) v.llr[b] = llr[b];
    return v;
  endfunction

  function string sprint();
    string s;
    s = $sformatf("vec#%0d ctx=%0d idx=%0d addr=0x%010h bytes=%0d", id, ctx, vec_index, addr,
                  nbytes);
    if (job_last) s = {s, " last"};
    if (tag_killed) s = {s, " tag.killed"};
    return s;
  endfunction
endclass
