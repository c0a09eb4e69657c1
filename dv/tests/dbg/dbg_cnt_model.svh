// dbg_cnt_model: reference model of the performance counter window (0x400 - 0x7FF), written
//   from the register map (doc/registers.rst, "Performance counters") and the counter bank's
//   section of doc/units/vtm_dbg.rst; it uses no definition of the RTL's packages except the
//   port types, and its addresses and counter map are typed in from the register map.
// Function: one call of step() per core cycle with the request and the increments of that
//   cycle; it answers the request from the state of the cycle (the answer is due one cycle
//   later), then applies the cycle's effects at its end: CNT_CTRL.CLEAR zeroes every counter and
//   flag, else a counter write loads its bytes (the counter's event of the cycle is lost), else
//   the counter adds its increment while RUN is 1; a carry out of bit 31 sets the counter's
//   sticky flag (a W1C write of the same cycle does not clear it) and raises the overflow pulse
//   in the next cycle. RUN written by byte 0 of CNT_CTRL applies from the next cycle.
// Included in tb_dbg_cnt (module scope: NUM_QR, NUM_LANES, NUM_RINGS, the port types).
class dbg_cnt_model;
  // Register map figures.
  localparam int unsigned NCnt = 88;  // counter indices
  localparam logic [11:0] ACtrl = 12'h400;
  localparam logic [11:0] AOvf0 = 12'h410;
  localparam logic [11:0] ACnt0 = 12'h500;

  int unsigned nq, nl, nr;
  bit run;
  bit [31:0] cnt[NCnt];
  bit ovf[NCnt];
  bit pulse;  // expected cnt_ovf_o in this cycle
  bit rsp_due;  // a request was made in the previous cycle
  bit [31:0] rsp_data;
  bit rsp_err;
  // Coverage of the run.
  int unsigned n_carry[NCnt];  // carries per counter
  int unsigned n_w1c_same;  // flag set and written 1 in the same cycle (stays set)
  int unsigned n_clear_carry;  // a carry would have happened in a clearing cycle
  int unsigned n_wr_lost;  // an increment lost to a counter write
  int unsigned n_frozen;  // increments offered while RUN was 0
  int unsigned n_ovf_clr;  // flags cleared by W1C
  int unsigned n_reads;  // counter reads answered

  function new(int unsigned q, int unsigned l, int unsigned r);
    nq = q;
    nl = l;
    nr = r;
    reset();
  endfunction

  // Counter i exists (register map, counter index tables).
  function bit mapped(int unsigned i);
    if (i < 16) return i <= 14;
    if (i < 48) return ((i - 16) / 16 < nq) && ((i - 16) % 16 <= 10);
    if (i < 80) return ((i - 48) / 8 < nl);
    if (i < 88) return (i - 80) < nr;
    return 0;
  endfunction

  function void reset();
    run = 0;
    pulse = 0;
    rsp_due = 0;
    for (int unsigned i = 0; i < NCnt; i++) begin
      cnt[i] = '0;
      ovf[i] = 0;
    end
  endfunction

  function bit [31:0] ovf_word(int unsigned w);
    bit [31:0] d = '0;
    for (int unsigned b = 0; b < 32; b++) begin
      if (32 * w + b < NCnt) d[b] = ovf[32*w+b] & mapped(32 * w + b);
    end
    return d;
  endfunction

  // Answer of a request of the window, from the state of this cycle.
  function void answer(vtm_reg_req_t req);
    int unsigned a = int'(req.addr);
    rsp_due  = 1;
    rsp_data = '0;
    rsp_err  = 0;
    if (a[1:0] != 2'b00) begin
      rsp_err = 1;
    end else if (a == ACtrl) begin
      if (!req.write) rsp_data = {31'b0, run};
    end else if (a >= AOvf0 && a < AOvf0 + 12) begin
      if (!req.write) rsp_data = ovf_word((a - AOvf0) / 4);
    end else if (a >= ACnt0 && a < ACnt0 + 4 * NCnt && mapped((a - ACnt0) / 4)) begin
      if (!req.write) begin
        rsp_data = cnt[(a-ACnt0)/4];
        n_reads++;
      end
    end else begin
      rsp_err = 1;
    end
  endfunction

  function void step(bit valid, vtm_reg_req_t req, logic [CNT_NUM-1:0][CNT_INC_W-1:0] inc);
    bit [31:0] m;
    bit [31:0] w1;
    bit clear;
    bit any_carry;
    bit run_next;
    int unsigned a;
    int unsigned wr_idx;  // counter written (NCnt: none)
    int unsigned ovf_w;  // overflow word written (3: none)
    rsp_due = 0;
    if (valid) answer(req);
    a = int'(req.addr);
    for (int unsigned b = 0; b < 4; b++) m[8*b+:8] = {8{req.strb[b]}};
    w1 = req.wdata & m;
    clear = 0;
    run_next = run;
    wr_idx = NCnt;
    ovf_w = 3;
    if (valid && req.write) begin
      if (a == ACtrl) begin
        clear = w1[1];
        if (req.strb[0]) run_next = req.wdata[0];
      end else if (a == AOvf0 || a == AOvf0 + 4 || a == AOvf0 + 8) begin
        ovf_w = (a - AOvf0) / 4;
      end else if (a >= ACnt0 && a < ACnt0 + 4 * NCnt && a[1:0] == 2'b00 && mapped(
              (a - ACnt0) / 4
          )) begin
        wr_idx = (a - ACnt0) / 4;
      end
    end
    any_carry = 0;
    for (int unsigned i = 0; i < NCnt; i++) begin
      bit [32:0] sum;
      bit carry;
      if (!mapped(i)) continue;
      sum   = {1'b0, cnt[i]} + 33'(inc[i]);
      carry = 0;
      if (!run && inc[i] != 0) n_frozen++;
      if (clear) begin
        if (run && sum[32]) n_clear_carry++;
        cnt[i] = '0;
      end else if (wr_idx == i) begin
        if (run && inc[i] != 0) n_wr_lost++;
        cnt[i] = w1 | (cnt[i] & ~m);
      end else if (run) begin
        cnt[i] = sum[31:0];
        carry  = sum[32];
      end
      if (carry) n_carry[i]++;
      if (clear) begin
        ovf[i] = 0;
      end else begin
        if (ovf_w == i / 32 && w1[i%32]) begin
          if (carry) n_w1c_same++;
          else if (ovf[i]) n_ovf_clr++;
          ovf[i] = 0;
        end
        if (carry) ovf[i] = 1;
      end
      any_carry |= carry;
    end
    pulse = any_carry & ~clear;
    run   = run_next;
  endfunction
endclass
