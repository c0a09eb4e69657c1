// jm_test_desc.svh: test jm_desc, descriptor validation (chapter "Descriptors and rings",
//   sections "Validation", "Status codes", "Rules common to errors"; included in the testbench
//   top).
// Function: for each rule of the validation list, descriptors that break exactly that rule (rule 1:
//   NT 0, and NT 5 to 7, which leaves no legal NR; rule 2: NR below NT, NR 0, NR 5 to 7; rule 3:
//   each constellation above MOD_MAX, where the configuration has one; rule 4: K 0, K_MAX + 1, 31;
//   rule 5: G 0, 4097, 8191; rule 6: V 0; rule 7: clip 0; rule 8: H_BASE, Y_BASE, H_STRIDE,
//   Y_STRIDE with each low-bit pattern; rule 9: one set bit in word 12, 13 or 15), and descriptor
//   reads with SLVERR on one beat (ST_DESC_ERR); in one pass over the rules the reserved bits of
//   words 0 - 4 and 8 (ignored) are set at random, in another they are 0. Each bad descriptor B is
//   written on ring 0 between two legal jobs A (absent in some cases) and C, all with one doorbell.
//   Expected: A completes normally, B is not started (no tile, no status write, CONS stays at B,
//   DONE_COUNT unchanged), C is not fetched, the ring reads RUNNING until A is done and then HALTED
//   with ERR_CODE ST_BAD_DESC or ST_DESC_ERR, ERR_ADDR = B's address and one JOB_ERR event; a
//   re-enable without repair halts again at B (in some cases); after B is repaired, ENABLE fetches
//   from CONS and B and C complete. Meanwhile ring 1 runs legal jobs (other rings are not
//   affected). Legal corners must pass and run: NT = NR = 1, NT 1 NR 4, NT = NR = 4, the largest
//   constellation, K 1 and K_MAX, G 1 and 4096, V 1, clip 1 and 127, scale 0 and 65535, strides 0,
//   an odd LLR_BASE, every reserved bit of words 0 - 4 and 8 set, a non-zero status word 14, and V
//   = 2^20 - 1 (its first tiles are checked, then the ring is aborted).

int unsigned desc_nbad;

// Breaks rule `rule` (1 .. 10, 10 = read error) of a legal job, variant chosen at random.
function automatic jm_job_t desc_break(jm_job_t j, int unsigned rule, output bit rd_err,
                                       output string what);
  rd_err = 1'b0;
  case (rule)
    1: begin
      if (($urandom % 3) == 0) begin
        j.nt = 5 + ($urandom % 3);
        what = $sformatf("NT %0d", j.nt);
      end else begin
        j.nt = 0;
        what = "NT 0";
      end
    end
    2: begin
      case ($urandom % 3)
        0: begin
          j.nt = 2 + ($urandom % 3);
          j.nr = j.nt - 1 - ($urandom % (j.nt - 1));
        end
        1: j.nr = 0;
        default: j.nr = 5 + ($urandom % 3);
      endcase
      what = $sformatf("NT %0d NR %0d", j.nt, j.nr);
    end
    3: begin
      j.modu = MOD_MAX_I + 1 + ($urandom % (3 - MOD_MAX_I));
      what   = $sformatf("constellation %0d, MOD_MAX %0d", j.modu, MOD_MAX_I);
    end
    4: begin
      case ($urandom % 3)
        0: j.k = 0;
        1: j.k = K_MAX + 1;
        default: j.k = 31;
      endcase
      what = $sformatf("K %0d", j.k);
    end
    5: begin
      case ($urandom % 3)
        0: j.g = 0;
        1: j.g = 4097;
        default: j.g = 8191;
      endcase
      what = $sformatf("G %0d", j.g);
    end
    6: begin
      desc_words_t tw;
      j.v  = 0;
      tw   = jm_encode(j);
      what = $sformatf("V 0, word 3 %h", tw[DW_COUNT]);
    end
    7: begin
      j.clip = 0;
      what   = "clip 0";
    end
    8: begin
      int unsigned lo;
      lo = 1 + ($urandom % 3);
      case ($urandom % 4)
        0: begin
          j.h_base = j.h_base | lo;
          what = $sformatf("H_BASE %h", j.h_base);
        end
        1: begin
          j.y_base = j.y_base | lo;
          what = $sformatf("Y_BASE %h", j.y_base);
        end
        2: begin
          j.h_stride = j.h_stride | lo;
          what = $sformatf("H_STRIDE %h", j.h_stride);
        end
        default: begin
          j.y_stride = j.y_stride | lo;
          what = $sformatf("Y_STRIDE %h", j.y_stride);
        end
      endcase
    end
    9: begin
      word_t b;
      b = 32'h1 << ($urandom % 32);
      case ($urandom % 3)
        0: j.w12 = b;
        1: j.w13 = b;
        default: j.w15 = b;
      endcase
      what = $sformatf("reserved word %h %h %h", j.w12, j.w13, j.w15);
    end
    default: begin
      rd_err = 1'b1;
      what   = "descriptor read error";
    end
  endcase
  return j;
endfunction

// One bad-descriptor case on ring 0; rsvd 1 sets random reserved (ignored) bits in words 0 - 4
// and 8 of the bad descriptor, 2 clears them, 0 leaves them as the legal job had them.
task automatic desc_case(int unsigned rule, int unsigned rsvd);
  jm_job_t a;
  jm_job_t b;
  jm_job_t b_ok;
  jm_job_t c;
  bit rd_err;
  bit with_a;
  string what;
  addr_t b_addr;
  int unsigned beats;
  vtm_status_e code;
  bit ok;
  beats = DESC_BYTES / (AXI_DW / 8);
  with_a = ($urandom % 4) != 0;
  a = rand_job(10);
  b_ok = rand_job(8);
  if (rsvd != 0) begin
    b_ok.rsvd_w0 = (rsvd == 1) ? $urandom : 0;
    b_ok.rsvd_w1 = (rsvd == 1) ? $urandom : 0;
    b_ok.rsvd_w2 = (rsvd == 1) ? $urandom : 0;
    b_ok.rsvd_w3 = (rsvd == 1) ? $urandom : 0;
    b_ok.rsvd_w4 = (rsvd == 1) ? $urandom : 0;
    b_ok.rsvd_w8 = (rsvd == 1) ? $urandom : 0;
  end
  b = desc_break(b_ok, rule, rd_err, what);
  c = rand_job(8);
  if (jm_check(jm_encode(b), K_MAX, MOD_MAX_I) == ST_OK && !rd_err) begin
    sb_err($sformatf("rule %0d: %s is legal in the reference model", rule, what));
  end
  code = rd_err ? ST_DESC_ERR : ST_BAD_DESC;
  if (with_a) void'(put_job(0, a));
  b_addr = put_job(0, b);
  if (rd_err) desc_err_beat[b_addr] = $urandom % beats;
  void'(put_job(0, c));
  doorbell(0);
  desc_nbad++;
  $display("desc case %0d: rule %0d, %s%s", desc_nbad, rule, what, with_a ? ", after a job" : "");
  wait_state(0, RING_HALTED, 20000, what);
  hold_state(0, RING_HALTED, 30, what);
  if (ring_stat[0].err_code != code || ring_stat[0].err_addr !== b_addr) begin
    sb_err($sformatf(
           "%s: ERR_CODE %0d ERR_ADDR %h, expected %0d %h",
           what,
           ring_stat[0].err_code,
           ring_stat[0].err_addr,
           code,
           b_addr
           ));
  end
  wait_quiet(2000, what);
  // Re-enabled without repair: halts again at the same descriptor.
  if (($urandom % 3) == 0) begin
    reg_ctrl(0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1, ok);
    wait_state(0, RING_HALTED, 2000, {what, ", enabled again"});
    wait_quiet(2000, what);
  end
  // Repair and restart from CONS.
  desc_err_beat.delete(b_addr);
  jm_store(b_addr, b_ok);
  reg_ctrl(0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1, ok);
  wait_empty(0, 20000, {what, ", repaired"});
  wait_quiet(2000, what);
endtask

task automatic test_desc();
  jm_job_t j;
  jm_job_t corner[$];
  int unsigned top_mod;
  bit ok;
  top_mod   = MOD_MAX_I;
  desc_nbad = 0;
  ring_setup(0, rand_ring_base(), 6 + ($urandom % 4), 1);
  if (NUM_RINGS > 1) ring_setup(1, rand_ring_base(), 8, 1);
  // Legal corners.
  corner.push_back(jm_legal(1, 1, 0, 1, 1, 1));
  corner.push_back(jm_legal(1, 4, top_mod, K_MAX, 4096, 9));
  corner.push_back(jm_legal(4, 4, top_mod, K_MAX, 2, 5));
  j = jm_legal(2, 3, 1, 1, 7, 12);
  j.clip = 1;
  j.scale = 0;
  j.h_stride = 0;
  j.y_stride = 0;
  j.llr_base = 40'h12_3456_7891;
  corner.push_back(j);
  j = jm_legal(3, 3, top_mod, K_MAX, 3, 7);
  j.clip = 127;
  j.scale = 16'hFFFF;
  j.rsvd_w0 = '1;
  j.rsvd_w1 = '1;
  j.rsvd_w2 = '1;
  j.rsvd_w3 = '1;
  j.rsvd_w4 = '1;
  j.rsvd_w8 = '1;
  j.w14 = 32'hDEAD_BEEF;
  corner.push_back(j);
  foreach (corner[i]) begin
    corner[i].flags = $urandom & 32'h7;
    if (i == 3) wait_empty(0, 20000, "legal corners");
    submit(0, corner[i]);
    if (jm_check(jm_encode(corner[i]), K_MAX, MOD_MAX_I) != ST_OK) begin
      sb_err($sformatf("legal corner %0d is illegal in the reference model", i));
    end
  end
  wait_empty(0, 20000, "legal corners");
  wait_quiet(2000, "legal corners");
  // Every rule, several variants each, in random order, with ring 1 busy meanwhile.
  for (int pass = 0; pass < 3; pass++) begin
    int unsigned rules[$];
    for (int unsigned rl = 1; rl <= 10; rl++) begin
      if (rl == 3 && MOD_MAX_I >= 3) continue;
      rules.push_back(rl);
    end
    rules.shuffle();
    foreach (rules[i]) begin
      if (NUM_RINGS > 1 && ring_stat[1].cons == RING_IDX_W'(sw_prod[1])) begin
        for (int k = 0; k < 3; k++) void'(put_job(1, rand_job(16)));
        doorbell(1);
      end
      desc_case(rules[i], pass);
    end
  end
  if (NUM_RINGS > 1) wait_empty(1, 20000, "ring 1");
  // V = 2^20 - 1: legal; the job starts and its first tiles are checked, then it is aborted.
  j = jm_legal(2, 2, 0, 1, 4096, 20'hF_FFFF);
  j.flags = 32'h2;
  submit(0, j);
  repeat (600) @(posedge clk);
  if (ring_stat[0].state != RING_RUNNING || sb_tiles[0].size() == 0) begin
    sb_err("V 2^20-1: the job is not running");
  end
  reg_ctrl(0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1, ok);
  wait_state(0, RING_STOPPED, 5000, "V 2^20-1 aborted");
  if (ring_stat[0].cons != RING_IDX_W'(sw_prod[0])) sb_err("V 2^20-1: CONS did not pass the job");
  wait_quiet(2000, "V 2^20-1");
endtask
