// dbg_cap_model: reference model of the capture window (0xC00 - 0xFFF), written from the
//   register map (doc/registers.rst, "Capture" and the general rules of PSTRB, PSLVERR and
//   reserved bits) and the capture section of doc/units/vtm_dbg.rst; offsets and fields are
//   typed in from the register map.
// Function: one call of step() per core cycle with the request, the distributor's vector, the
//   lanes' outputs and survivor lists and the context tag table of that cycle. It answers the
//   request from the state of the cycle (due one cycle later) and applies the cycle's effects at
//   its end:
//   - CAP_CTRL (W1P, merged by PSTRB): DISARM clears ARMED and PENDING and wins over ARM; ARM
//     clears PENDING, DONE, KILLED and LANE and sets ARMED;
//   - a vector sent to lane l matches when ARMED is 1, its tag's capture flag is 1, its ring
//     equals CAP_RING, its vector index CAP_VEC and the table's job tag of its context CAP_TAG:
//     R (0 below the diagonal), z, the sizes, the sequence number and l are captured, ARMED
//     clears, PENDING sets;
//   - lane LANE's output taken with the captured sequence number while PENDING: the LLRs, the
//     two counters, the killed flag and the survivor list are captured, PENDING clears, DONE
//     sets;
//   - a CAP_CTRL write that arms or disarms in the cycle of either match wins: the match is
//     ignored (unit page); a write of neither bit, or with PSTRB[0] = 0, changes nothing (the
//     register map's PSTRB rule), so a match of that cycle stands;
//   - CAP_RING, CAP_TAG, CAP_VEC are written per byte and apply from the next cycle.
//   Captured data are undefined until captured (reset column "undefined"); the reset column
//   gives CAP_PARAMS, CAP_COUNTS and CAP_SEQ 0 after reset, which is compared only with
//   strict_reset set (test "reset").
// Included in tb_dbg_cap (module scope: NUM_LANES, K_MAX, the port types).
class dbg_cap_model;
  // Registers.
  bit [2:0] ring;
  bit [15:0] tag;
  bit [19:0] vec;
  bit armed, pending, done, killed;
  int unsigned lane;
  // Captured data as read (32-bit words) and whether they are defined.
  bit [31:0] r_w[4][4];
  bit [31:0] z_w[4];
  bit [31:0] params_w, counts_w, seq_w;
  bit [15:0] seq;
  int unsigned cap_nt, cap_bits, cap_k;  // sizes of the captured vector (LLR bytes, K)
  bit [31:0] llr_w[8];
  bit [31:0] surv_w[16][3];
  bit in_known, out_known, reset_known;
  bit strict_reset;
  // Answer due in this cycle.
  bit rsp_due;
  bit [31:0] rsp_data;
  bit rsp_err;
  bit rsp_data_known;
  // Coverage of the run.
  int unsigned n_in_match, n_out_match, n_cancel_in, n_cancel_out, n_killed, n_arm, n_disarm;
  int unsigned n_miss[5];  // near misses: capture flag, ring, tag, vector index, not armed
  int unsigned n_seq_miss, n_lane_miss;  // outputs with another sequence number or lane
  int unsigned n_reads[8];  // answers compared: control, status/ids, sizes, R, z, LLR, surv, err
  int unsigned n_unknown;  // answers not compared (data undefined)

  function new();
    strict_reset = 0;
    n_in_match = 0;
    n_out_match = 0;
    n_cancel_in = 0;
    n_cancel_out = 0;
    n_killed = 0;
    n_arm = 0;
    n_disarm = 0;
    n_seq_miss = 0;
    n_lane_miss = 0;
    n_unknown = 0;
    for (int i = 0; i < 5; i++) n_miss[i] = 0;
    for (int i = 0; i < 8; i++) n_reads[i] = 0;
    in_known  = 0;
    out_known = 0;
    reset();
  endfunction

  function void reset();
    ring = 0;
    tag = 0;
    vec = 0;
    armed = 0;
    pending = 0;
    done = 0;
    killed = 0;
    lane = 0;
    in_known = 0;
    out_known = 0;
    reset_known = strict_reset;
    rsp_due = 0;
  endfunction

  static function bit [7:0] sx5(bit [4:0] s);
    return {{3{s[4]}}, s};
  endfunction

  function void answer(vtm_reg_req_t req);
    int unsigned off;
    bit ro, known, hit;
    bit [31:0] d;
    int unsigned cls;
    off = int'(req.addr) - 'hC00;
    ro = 1;
    hit = 1;
    known = 1;
    d = 0;
    cls = 7;
    if (req.addr[1:0] != 2'b00) hit = 0;
    else if (off == 'h00) begin
      ro  = 0;
      cls = 0;
    end else if (off == 'h04) begin
      d   = {26'b0, 2'(lane), killed, done, pending, armed};
      cls = 1;
    end else if (off == 'h08) begin
      d   = ring;
      ro  = 0;
      cls = 1;
    end else if (off == 'h0C) begin
      d   = tag;
      ro  = 0;
      cls = 1;
    end else if (off == 'h10) begin
      d   = vec;
      ro  = 0;
      cls = 1;
    end else if (off == 'h14 || off == 'h1C) begin
      d = (off == 'h14) ? params_w : seq_w;
      known = in_known;
      if (!in_known && reset_known) begin
        d = 0;
        known = 1;
      end
      cls = 2;
    end else if (off == 'h18) begin
      d = counts_w;
      known = out_known;
      if (!out_known && reset_known) begin
        d = 0;
        known = 1;
      end
      cls = 2;
    end else if (off >= 'h40 && off < 'h80) begin
      d = r_w[(off-'h40)/16][(off%16)/4];
      known = in_known;
      cls = 3;
    end else if (off >= 'h80 && off < 'h90) begin
      d = z_w[(off-'h80)/4];
      known = in_known;
      cls = 4;
    end else if (off >= 'hC0 && off < 'hE0) begin
      d = llr_w[(off-'hC0)/4];
      known = out_known;
      cls = 5;
    end else if (off >= 'h100 && off < 'h200 && (off - 'h100) / 16 < K_MAX && off % 16 != 12) begin
      d = surv_w[(off-'h100)/16][(off%16)/4];
      known = out_known;
      cls = 6;
    end else hit = 0;
    rsp_due = 1;
    rsp_err = !hit || (req.write && ro);
    if (rsp_err || req.write) begin
      d = 0;
      known = 1;
    end
    if (rsp_err) cls = 7;
    if (known) n_reads[cls]++;
    else n_unknown++;
    rsp_data = d;
    rsp_data_known = known;
  endfunction

  function void step(bit valid, vtm_reg_req_t req, logic [NUM_LANES-1:0] dv, vtm_lane_in_t din,
                     logic [NUM_LANES-1:0] ov, logic [NUM_LANES-1:0] ordy,
                     vtm_lane_out_t [NUM_LANES-1:0] od, vtm_llr_surv_t [NUM_LANES-1:0] surv,
                     logic [CTX_LIMIT-1:0][TRC_TAG_W-1:0] ctx_tag);
    bit [31:0] m, w1;
    bit ctrl_wr, arm, disarm, in_m, out_m;
    int unsigned in_l;
    rsp_due = 0;
    if (valid) answer(req);
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{req.strb[b]}};
    w1 = req.wdata & m;
    ctrl_wr = valid && req.write && req.addr == 12'hC00;
    arm = ctrl_wr && w1[0];
    disarm = ctrl_wr && w1[1];
    // Input match.
    in_m = 0;
    in_l = 0;
    for (int unsigned l = 0; l < NUM_LANES; l++) if (dv[l]) in_l = l;
    if (dv != 0) begin
      bit f0 = din.tag.capture;
      bit f1 = (din.tag.ring == ring);
      bit f2 = (ctx_tag[din.tag.ctx] == tag);
      bit f3 = (din.tag.vec_index == vec);
      if (f0 && f1 && f2 && f3) begin
        if (!armed) n_miss[4]++;
        else in_m = 1;
      end else if (armed) begin
        if (!f0 && f1 && f2 && f3) n_miss[0]++;
        if (f0 && !f1 && f2 && f3) n_miss[1]++;
        if (f0 && f1 && !f2 && f3) n_miss[2]++;
        if (f0 && f1 && f2 && !f3) n_miss[3]++;
      end
    end
    // Output match.
    out_m = 0;
    if (pending) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (!(ov[l] && ordy[l])) continue;
        if (l == lane && od[l].tag.seq == seq) out_m = 1;
        else if (l == lane) n_seq_miss++;
        else if (od[l].tag.seq == seq) n_lane_miss++;
      end
    end
    if ((arm || disarm) && in_m) n_cancel_in++;
    if ((arm || disarm) && out_m) n_cancel_out++;
    if (disarm) begin
      n_disarm++;
      armed   = 0;
      pending = 0;
    end else if (arm) begin
      n_arm++;
      armed = 1;
      pending = 0;
      done = 0;
      killed = 0;
      lane = 0;
    end else if (in_m) begin
      n_in_match++;
      for (int i = 0; i < 4; i++) begin
        for (int j = 0; j < 4; j++) begin
          r_w[i][j] = (j < i) ? 32'h0 : {din.r[i][j].im, din.r[i][j].re};
        end
        z_w[i] = {din.z[i].im, din.z[i].re};
      end
      params_w = 0;
      params_w[2:0] = din.params.nt;
      params_w[6:4] = din.params.nr;
      params_w[9:8] = din.params.modu;
      params_w[20:16] = din.params.k;
      cap_nt = din.params.nt;
      cap_bits = 2 * (int'(din.params.modu) + 1);
      cap_k = din.params.k;
      seq = din.tag.seq;
      seq_w = {16'h0, din.tag.seq};
      in_known = 1;
      armed = 0;
      pending = 1;
      lane = in_l;
    end else if (out_m) begin
      n_out_match++;
      for (int w = 0; w < 8; w++) begin
        for (int b = 0; b < 4; b++) llr_w[w][8*b+:8] = od[lane].llr[4*w+b];
      end
      counts_w = {16'h0, 8'(od[lane].relaxed_fills), 8'(od[lane].dp_used)};
      for (int e = 0; e < 16; e++) begin
        vtm_path_t p = surv[lane][e];
        surv_w[e][0] = {12'h0, p.ped};
        surv_w[e][1] = {sx5(p.sym[1].im), sx5(p.sym[1].re), sx5(p.sym[0].im), sx5(p.sym[0].re)};
        surv_w[e][2] = {sx5(p.sym[3].im), sx5(p.sym[3].re), sx5(p.sym[2].im), sx5(p.sym[2].re)};
      end
      out_known = 1;
      pending = 0;
      done = 1;
      killed = od[lane].tag.killed;
      if (killed) n_killed++;
    end
    // CAP_RING, CAP_TAG, CAP_VEC: per byte, from the next cycle.
    if (valid && req.write) begin
      case (req.addr)
        12'hC08: ring = 3'((w1 | (32'(ring) & ~m)));
        12'hC0C: tag = 16'((w1 | (32'(tag) & ~m)));
        12'hC10: vec = 20'((w1 | (32'(vec) & ~m)));
        default: ;
      endcase
    end
  endfunction
endclass
