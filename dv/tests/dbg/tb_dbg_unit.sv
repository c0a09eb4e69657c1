// tb_dbg_unit: self-checking unit testbench of vtm_dbg as a whole (doc/units/vtm_dbg.rst;
//   doc/registers.rst, "Performance counters", "Trace", "Capture").
// Function: drives every input of the unit directly: the register request (all four address
//   windows, one request at least two cycles apart as behind the APB crossing), the observed
//   handshakes (within their protocols, as in tb_dbg_evt), the job manager's job events and ring
//   states, descriptor beats with their tag word, the tile headers and the capture data. It
//   composes the block models written from the register map: dbg_evt_model feeds the counter
//   increments to dbg_cnt_model, a trace source model (below, from the register map's event
//   table and the unit page's event sources) feeds dbg_trace_model one cycle after the events,
//   and a job tag table written by START feeds the trace tags and dbg_cap_model. Every answer
//   (of the block the request's window names), cnt_ovf_o and trace_full_o are compared in every
//   cycle. Requests below 0x400 go to no block: they must change nothing (their answer belongs
//   to vtm_regs and is not compared).
// Trace sources (register map, event table; unit page, "Event sources"): DESC from the last
//   descriptor beat with the ring's JOB_TAG word as its beat passed; START (tag, argument the
//   context; writes the context's tag), DONE / ERROR (status) and ABORT / descriptor ERROR per
//   ring; an ABORT is kept only if the ring is ABORTING in the next cycle; TILE from a tile
//   command taken (engine that took it, the context's tag, the tile's first vector index);
//   QR_DONE per engine from its last output vector taken; REP_DONE per engine from the replay's
//   last vector of a group_last tile taken; STATE on a change of the ring state ([2:0] new,
//   [6:4] old, from IDLE after reset); THROTTLE on a change of a ring's throttled level.
// Tests (+TEST=<name>, +SEED=<n>, +WATCHDOG=<cycles>): random (all of it, with resets).
// The test fails unless counters were read, trace entries compared, matches captured, and
//   events of every trace class recorded.
// Latency: none (testbench). Handshakes: the register request and its answer one cycle later.
module tb_dbg_unit #(
    parameter  int unsigned NUM_QR      = 2,
    parameter  int unsigned NUM_LANES   = 4,
    parameter  int unsigned NUM_RINGS   = 8,
    parameter  int unsigned K_MAX       = 16,
    parameter  int unsigned AXI_DW      = 128,
    parameter  int unsigned TRACE_DEPTH = 2048,
    localparam int unsigned NCLS        = 7 + 2 * NUM_QR,
    localparam int unsigned DEPTH       = TRACE_DEPTH
);
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_jm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_llr_pkg::*;
  import vtm_dbg_pkg::*;

  localparam int unsigned Beats = 512 / AXI_DW;  // beats of a 64-byte descriptor
  localparam int unsigned TagBeat = (11 * 32) / AXI_DW;  // descriptor word 11, JOB_TAG
  localparam int unsigned TagLsb = (11 * 32) % AXI_DW;

  logic clk;
  logic rst_n;
  logic req_valid;
  vtm_reg_req_t req;
  vtm_reg_rsp_t rsp;
  logic cnt_ovf, trace_full;
  vtm_dbg_evt_t ev;
  vtm_jm_dbg_evt_t [NUM_RINGS-1:0] jm;
  vtm_ring_state_e [NUM_RINGS-1:0] rstate;
  logic desc_valid;
  vtm_desc_beat_t desc_beat;
  logic [AXI_DW-1:0] desc_data;
  vtm_tile_hdr_t cmd_hdr;
  vtm_tile_hdr_t [NUM_QR-1:0] qr_hdr, rep_hdr;
  vtm_lane_in_t din;
  vtm_lane_out_t [NUM_LANES-1:0] od;
  vtm_llr_surv_t [NUM_LANES-1:0] surv;

  vtm_dbg #(
      .NUM_QR     (NUM_QR),
      .NUM_LANES  (NUM_LANES),
      .NUM_RINGS  (NUM_RINGS),
      .K_MAX      (K_MAX),
      .AXI_DW     (AXI_DW),
      .TRACE_DEPTH(TRACE_DEPTH)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cdc_regs_req_valid_i (req_valid),
      .cdc_regs_req_i       (req),
      .dbg_regs_rsp_o       (rsp),
      .dbg_regs_cnt_ovf_o   (cnt_ovf),
      .dbg_regs_trace_full_o(trace_full),
      .dbg_evt_i            (ev),
      .jm_dbg_evt_i         (jm),
      .jm_regs_ring_state_i (rstate),
      .rd_jm_desc_valid_i   (desc_valid),
      .rd_jm_desc_beat_i    (desc_beat),
      .rd_jm_desc_data_i    (desc_data),
      .jm_tb_cmd_hdr_i      (cmd_hdr),
      .qr_dist_hdr_i        (qr_hdr),
      .rep_dist_hdr_i       (rep_hdr),
      .dist_lane_data_i     (din),
      .lane_rob_data_i      (od),
      .lane_cap_surv_i      (surv)
  );

  `include "dbg_tb_drv.svh"
  `include "dbg_evt_model.svh"
  `include "dbg_cnt_model.svh"
  `include "dbg_trace_model.svh"
  `include "dbg_cap_model.svh"

dbg_evt_model emodel;
  dbg_cnt_model cmodel;
  dbg_trace_model tmodel;
  dbg_cap_model pmodel;
  dbg_tb_drv drv;
  dbg_tb_hs #(NUM_QR, NUM_LANES, NUM_RINGS) hs;
  int unsigned checks, resets;
  int unsigned p_v, p_r, p_l, p_s, p_job;
  int unsigned reset_left, idle_left;
  bit started;
  // Trace source model: the job tag table, kept tags, previous levels, the registered events.
  bit [15:0] ctx_tag[CTX_LIMIT];
  bit ctx_known[CTX_LIMIT];
  bit [15:0] desc_tag[NUM_RINGS];
  vtm_ring_state_e st_prev[NUM_RINGS];
  bit thr_prev[NUM_RINGS];
  logic [NCLS-1:0][NUM_RINGS-1:0] sv_q;
  vtm_trc_evt_t [NCLS-1:0][NUM_RINGS-1:0] se_q;
  bit abort_q[NUM_RINGS];
  int unsigned n_cls[NCLS];
  int unsigned n_abort_dropped;
  // Descriptor in flight.
  int unsigned d_beat, d_ring;
  bit d_active;
  // Cycles after a reset in which every ring starts a job in both contexts (slot 1, then 0):
  // the tag table has no reset value, so every context is written before any event reads it.
  int unsigned preamble;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fill(ref logic [4095:0] b, input int unsigned n);
    for (int unsigned i = 0; i < n; i += 32) b[i+:32] = drv.rnd();
  endfunction

  // Observed handshakes, within their protocols (as tb_dbg_evt).
  function automatic void gen_evt();
    ev = '0;
    ev = hs.gen(
        ev,
        emodel.rd_out,
        emodel.wr_out,
        emodel.tb_occ,
        emodel.qr_occ,
        emodel.rep_held,
        emodel.lane_occ,
        p_v,
        p_r,
        p_l,
        p_s,
        p_s / 4,
        1'b0
    );
  endfunction

  // Job events, ring states, descriptor beats, headers, capture data.
  function automatic void gen_other();
    logic [4095:0] b;
    bit found;
    int unsigned c;
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      vtm_jm_dbg_evt_t j;
      fill(b, $bits(vtm_jm_dbg_evt_t));
      j = vtm_jm_dbg_evt_t'(b[$bits(vtm_jm_dbg_evt_t)-1:0]);
      j.start = drv.pm(p_job) || preamble > 0;
      j.start_ctx = CTX_W'(2 * r + ((preamble > 0) ? preamble - 1 : drv.rnd() % 2));
      if (drv.pm(500)) j.start_tag = pmodel.tag;  // jobs whose tag the capture is armed with
      j.done = drv.pm(p_job);
      j.done_status = drv.pm(500) ? ST_OK : vtm_status_e'(drv.rnd() % 7);
      j.derr = drv.pm(p_job / 2);
      j.abort_acc = !j.derr && drv.pm(p_job / 2);
      jm[r] = j;
      // Ring state: ABORTING after half of the accepted aborts, else a change now and then.
      if (abort_q[r] && drv.pm(500)) rstate[r] = RING_ABORTING;
      else if (drv.pm(p_job / 2)) rstate[r] = vtm_ring_state_e'(drv.rnd() % 6);
      abort_q[r] = j.abort_acc;
    end
    // Descriptor beats: 64 bytes in order; the last beat raises desc_last.
    desc_valid = 1'b0;
    fill(b, AXI_DW + $bits(vtm_desc_beat_t));
    desc_data = b[AXI_DW-1:0];
    desc_beat = vtm_desc_beat_t'(b[AXI_DW+:$bits(vtm_desc_beat_t)]);
    if (!d_active && drv.pm(p_job * 2)) begin
      d_active = 1'b1;
      d_beat   = 0;
      d_ring   = drv.rnd() % NUM_RINGS;
    end
    if (d_active && drv.pm(700)) begin
      desc_valid = 1'b1;
      desc_beat.ring = RING_W'(d_ring);
      desc_beat.beat = 3'(d_beat);
      desc_beat.last = (d_beat == Beats - 1);
      d_beat++;
      if (d_beat == Beats) d_active = 1'b0;
    end
    ev.desc_last = desc_valid && desc_beat.last;
    // Tile headers: contexts of the rings (written by the preamble).
    fill(b, $bits(vtm_tile_hdr_t));
    cmd_hdr = vtm_tile_hdr_t'(b[$bits(vtm_tile_hdr_t)-1:0]);
    cmd_hdr.ctx = CTX_W'(drv.rnd() % (2 * NUM_RINGS));
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      fill(b, $bits(vtm_tile_hdr_t));
      qr_hdr[e] = vtm_tile_hdr_t'(b[$bits(vtm_tile_hdr_t)-1:0]);
      qr_hdr[e].ctx = CTX_W'(drv.rnd() % (2 * NUM_RINGS));
      fill(b, $bits(vtm_tile_hdr_t));
      rep_hdr[e] = vtm_tile_hdr_t'(b[$bits(vtm_tile_hdr_t)-1:0]);
      rep_hdr[e].ctx = CTX_W'(drv.rnd() % (2 * NUM_RINGS));
    end
    // The distributor's vector: often one that matches the armed capture.
    fill(b, $bits(vtm_lane_in_t));
    din = vtm_lane_in_t'(b[$bits(vtm_lane_in_t)-1:0]);
    found = 0;
    c = 0;
    for (int unsigned i = 0; i < CTX_LIMIT; i++) begin
      if (ctx_known[i] && ctx_tag[i] == pmodel.tag) begin
        found = 1;
        c = i;
      end
    end
    if (found && drv.pm(300)) begin
      din.tag.capture = drv.pm(900);
      din.tag.ring = drv.pm(900) ? pmodel.ring : RING_W'(drv.rnd());
      din.tag.vec_index = drv.pm(900) ? pmodel.vec : VCOUNT_W'(drv.rnd());
      din.tag.ctx = CTX_W'(c);
    end else if (!ctx_known[din.tag.ctx]) begin
      din.tag.capture = 1'b0;  // the table entry is undefined: never a match in doubt
    end
    din.params.nt = NT_W'(1 + drv.rnd() % 4);
    din.params.k  = K_W'(1 + drv.rnd() % K_MAX);
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      fill(b, $bits(vtm_lane_out_t));
      od[l] = vtm_lane_out_t'(b[$bits(vtm_lane_out_t)-1:0]);
      fill(b, $bits(vtm_llr_surv_t));
      surv[l] = vtm_llr_surv_t'(b[$bits(vtm_llr_surv_t)-1:0]);
      if (drv.pm(300)) od[l].tag.seq = pmodel.seq;
      if (pmodel.in_known) begin
        for (int unsigned i = pmodel.cap_nt * pmodel.cap_bits; i < LLR_PER_VEC_MAX; i++) begin
          od[l].llr[i] = '0;
        end
        for (int unsigned e = pmodel.cap_k; e < K_LIMIT; e++) surv[l][e] = '0;
      end
    end
  endfunction

  // The trace sources of this cycle (registered: presented to the trace in the next cycle).
  function automatic void trace_sources(output logic [NCLS-1:0][NUM_RINGS-1:0] sv,
                                        output vtm_trc_evt_t [NCLS-1:0][NUM_RINGS-1:0] se);
    int unsigned cr = 6 + NUM_QR;  // REP_DONE of engine 0
    int unsigned ct = 6 + 2 * NUM_QR;  // THROTTLE
    sv = '0;
    se = '0;
    if (ev.desc_last) begin
      sv[0][0] = 1'b1;
      se[0][0].kind = TRC_KIND_DESC;
      se[0][0].ring = desc_beat.ring;
      se[0][0].tag = desc_tag[desc_beat.ring];
    end
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      vtm_dbg_eng_evt_t g = ev.eng[e];
      if (g.jm_tb_cmd_valid && g.jm_tb_cmd_ready) begin
        sv[4][0] = 1'b1;
        se[4][0].kind = TRC_KIND_TILE;
        se[4][0].ring = cmd_hdr.ring;
        se[4][0].engine = 1'(e);
        se[4][0].tag = ctx_tag[cmd_hdr.ctx];
        se[4][0].arg = cmd_hdr.vec_first;
      end
      if (g.qr_dist_valid && g.qr_dist_ready && g.qr_dist_last) begin
        sv[6+e][0] = 1'b1;
        se[6+e][0].kind = TRC_KIND_QR_DONE;
        se[6+e][0].ring = qr_hdr[e].ring;
        se[6+e][0].engine = 1'(e);
        se[6+e][0].tag = ctx_tag[qr_hdr[e].ctx];
        se[6+e][0].arg = qr_hdr[e].vec_first;
      end
      if (g.rep_dist_valid && g.rep_dist_ready && g.rep_dist_last && rep_hdr[e].group_last) begin
        sv[cr+e][0] = 1'b1;
        se[cr+e][0].kind = TRC_KIND_REP_DONE;
        se[cr+e][0].ring = rep_hdr[e].ring;
        se[cr+e][0].engine = 1'(e);
        se[cr+e][0].tag = ctx_tag[rep_hdr[e].ctx];
        se[cr+e][0].arg = rep_hdr[e].vec_first;
      end
    end
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      vtm_jm_dbg_evt_t j = jm[r];
      if (j.start) begin
        sv[1][r] = 1'b1;
        se[1][r].kind = TRC_KIND_START;
        se[1][r].ring = RING_W'(r);
        se[1][r].tag = j.start_tag;
        se[1][r].arg = TRC_ARG_W'(j.start_ctx);
      end
      if (j.done) begin
        sv[2][r] = 1'b1;
        se[2][r].kind = (j.done_status == ST_OK) ? TRC_KIND_DONE : TRC_KIND_ERROR;
        se[2][r].ring = RING_W'(r);
        se[2][r].tag = j.done_tag;
        se[2][r].arg = TRC_ARG_W'(j.done_status);
      end
      if (j.derr) begin
        sv[3][r] = 1'b1;
        se[3][r].kind = TRC_KIND_ERROR;
        se[3][r].ring = RING_W'(r);
        se[3][r].tag = j.derr_tag;
        se[3][r].arg = TRC_ARG_W'(j.derr_status);
      end else if (j.abort_acc) begin
        sv[3][r] = 1'b1;
        se[3][r].kind = TRC_KIND_ABORT;
        se[3][r].ring = RING_W'(r);
      end
      if (rstate[r] != st_prev[r]) begin
        sv[5][r] = 1'b1;
        se[5][r].kind = TRC_KIND_STATE;
        se[5][r].ring = RING_W'(r);
        se[5][r].arg = TRC_ARG_W'({st_prev[r], 1'b0, rstate[r]});
      end
      if (ev.throttled[r] != thr_prev[r]) begin
        sv[ct][r] = 1'b1;
        se[ct][r].kind = TRC_KIND_THROTTLE;
        se[ct][r].ring = RING_W'(r);
        se[ct][r].arg = TRC_ARG_W'(ev.throttled[r]);
      end
    end
  endfunction

  function automatic void src_reset();
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      st_prev[r]  = RING_IDLE;
      thr_prev[r] = 1'b0;
      rstate[r]   = RING_IDLE;
      abort_q[r]  = 1'b0;
    end
    sv_q = '0;
    d_active = 1'b0;
    preamble = 2;
    for (int unsigned i = 0; i < CTX_LIMIT; i++) ctx_known[i] = 1'b0;
  endfunction

  function automatic void check_outputs();
    if (cnt_ovf !== cmodel.pulse) begin
      drv.fail($sformatf("cnt_ovf_o %b, model %b", cnt_ovf, cmodel.pulse));
    end
    if (trace_full !== tmodel.pulse) begin
      drv.fail($sformatf("trace_full_o %b, model %b", trace_full, tmodel.pulse));
    end
    if (cmodel.rsp_due || tmodel.rsp_due || pmodel.rsp_due) begin
      bit [31:0] d;
      bit e, k;
      checks++;
      if (cmodel.rsp_due) begin
        d = cmodel.rsp_data;
        e = cmodel.rsp_err;
        k = 1;
      end else if (tmodel.rsp_due) begin
        d = tmodel.rsp_data;
        e = tmodel.rsp_err;
        k = tmodel.rsp_data_known;
      end else begin
        d = pmodel.rsp_data;
        e = pmodel.rsp_err;
        k = pmodel.rsp_data_known;
      end
      drv.check_answer(req, rsp, d, e, k);
    end
  endfunction

  // A request now and then: the three windows and the window of vtm_regs.
  function automatic void gen_req(output bit v);
    int unsigned c = drv.rnd() % 1000;
    v = 1'b1;
    req.write = 1'b0;
    req.strb = 4'h0;
    req.wdata = drv.rnd();
    if (c < 40) begin
      req.write = 1'b1;
      req.addr  = 12'h400;
      req.wdata = (drv.rnd() % 8 == 0) ? 32'h2 : 32'h1;
      req.strb  = 4'hF;
    end else if (c < 200) req.addr = APB_AW'(12'h500 + 4 * (drv.rnd() % 88));
    else if (c < 220) begin
      req.write = 1'b1;
      req.addr  = APB_AW'(12'h500 + 4 * (drv.rnd() % 88));
      req.wdata = 32'hFFFF_FF00 | drv.rnd() % 256;
      req.strb  = 4'hF;
    end else if (c < 260) req.addr = APB_AW'(12'h400 + 4 * (drv.rnd() % 256));
    else if (c < 280) begin
      req.write = 1'b1;
      req.addr  = 12'h800;
      req.wdata = 32'h1 | (drv.rnd() & 32'h6);
      req.strb  = 4'hF;
    end else if (c < 290) begin
      req.write = 1'b1;
      req.addr  = 12'h804;
      req.wdata = (drv.rnd() % 2) ? 32'h00FF_03FF : drv.rnd();
      req.strb  = 4'(drv.rnd());
    end else if (c < 450) req.addr = APB_AW'(12'h820 + 4 * (drv.rnd() % 3));
    else if (c < 500) req.addr = APB_AW'(12'h800 + 4 * (drv.rnd() % 12));
    else if (c < 520) begin
      req.write = 1'b1;
      req.addr  = 12'h818;
      req.strb  = 4'(drv.rnd());
    end else if (c < 560) begin
      req.write = 1'b1;
      req.addr  = 12'hC00;
      req.wdata = (drv.rnd() % 4 == 0) ? 32'h2 : 32'h1;
      req.strb  = 4'hF;
    end else if (c < 600) begin
      req.write = 1'b1;
      req.addr  = APB_AW'(12'hC08 + 4 * (drv.rnd() % 3));
      req.wdata = drv.rnd() % 4;
      req.strb  = 4'hF;
    end else if (c < 620) begin
      req.write = 1'b1;
      req.addr  = 12'hC0C;
      req.wdata = ctx_tag[drv.rnd()%CTX_LIMIT];
      req.strb  = 4'hF;
    end else if (c < 800) req.addr = APB_AW'(12'hC00 + 4 * (drv.rnd() % 256));
    else if (c < 850) begin
      req.write = drv.pm(500);
      req.addr  = APB_AW'(drv.rnd() % 1024);
      req.strb  = 4'(drv.rnd());
    end else if (c < 870) begin
      req.write = 1'b1;
      req.addr  = APB_AW'(12'h400 + drv.rnd() % 3072);
      req.strb  = 4'(drv.rnd());
    end else v = 1'b0;
    if (!req.write) req.strb = 4'h0;
  endfunction

  always @(negedge clk) begin
    bit v;
    logic [NCLS-1:0][NUM_RINGS-1:0] sv, tv;
    vtm_trc_evt_t [NCLS-1:0][NUM_RINGS-1:0] se;
    logic [NUM_LANES-1:0] dvl, ovl, ordl;
    v = 1'b0;
    if (started) begin
      drv.tick();
      if (reset_left > 0) begin
        reset_left--;
        rst_n = 1'b0;
        req_valid = 1'b0;
        emodel.reset();
        cmodel.reset();
        tmodel.reset();
        pmodel.reset();
        src_reset();
        gen_evt();
        gen_other();
        for (int unsigned r = 0; r < NUM_RINGS; r++) rstate[r] = RING_IDLE;
      end else begin
        rst_n = 1'b1;
        check_outputs();
        if (idle_left > 0) idle_left--;
        else begin
          gen_req(v);
          if (v) idle_left = 1 + drv.rnd() % 2;
        end
        req_valid = v;
        begin
          int unsigned pv;
          pv = p_v;
          if (preamble > 0) p_v = 0;
          gen_evt();
          gen_other();
          p_v = pv;
        end
        // The trace sees the sources of the previous cycle; an ABORT only if the ring is
        // ABORTING now.
        tv = sv_q;
        for (int unsigned r = 0; r < NUM_RINGS; r++) begin
          if (sv_q[3][r] && se_q[3][r].kind == TRC_KIND_ABORT && rstate[r] != RING_ABORTING) begin
            tv[3][r] = 1'b0;
            n_abort_dropped++;
          end
        end
        for (int unsigned c = 0; c < NCLS; c++) begin
          for (int unsigned r = 0; r < NUM_RINGS; r++) n_cls[c] += tv[c][r];
        end
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          dvl[l]  = ev.lane[l].dist_lane_valid;
          ovl[l]  = ev.lane[l].lane_rob_valid;
          ordl[l] = ev.lane[l].lane_rob_ready;
        end
        begin
          logic [CTX_LIMIT-1:0][TRC_TAG_W-1:0] tt;
          for (int unsigned i = 0; i < CTX_LIMIT; i++) tt[i] = ctx_tag[i];
          cmodel.step(v && req.addr[11:10] == 2'd1, req, emodel_inc());
          tmodel.step(v && req.addr[11:10] == 2'd2, req, tv, se_q);
          pmodel.step(v && req.addr[11:10] == 2'd3, req, dvl, din, ovl, ordl, od, surv, tt);
        end
        emodel.step(ev);
        trace_sources(sv, se);
        sv_q = sv;
        for (int unsigned c = 0; c < NCLS; c++) begin
          for (int unsigned r = 0; r < NUM_RINGS; r++) if (sv[c][r]) se_q[c][r] = se[c][r];
        end
        // State kept for the next cycle: tags, previous levels.
        for (int unsigned r = 0; r < NUM_RINGS; r++) begin
          if (jm[r].start) begin
            ctx_tag[jm[r].start_ctx]   = jm[r].start_tag;
            ctx_known[jm[r].start_ctx] = 1'b1;
          end
          st_prev[r]  = rstate[r];
          thr_prev[r] = ev.throttled[r];
        end
        if (preamble > 0) preamble--;
        if (desc_valid && desc_beat.beat == 3'(TagBeat)) begin
          desc_tag[desc_beat.ring] = desc_data[TagLsb+:16];
        end
      end
    end
  end

  function automatic logic [CNT_NUM-1:0][CNT_INC_W-1:0] emodel_inc();
    logic [CNT_NUM-1:0][CNT_INC_W-1:0] x;
    for (int unsigned i = 0; i < CNT_NUM; i++) x[i] = CNT_INC_W'(emodel.exp_inc[i]);
    return x;
  endfunction

  initial begin
    started = 1'b0;
    checks = 0;
    resets = 0;
    idle_left = 0;
    n_abort_dropped = 0;
    for (int unsigned c = 0; c < NCLS; c++) n_cls[c] = 0;
    for (int unsigned i = 0; i < CTX_LIMIT; i++) ctx_known[i] = 1'b0;
    for (int unsigned r = 0; r < NUM_RINGS; r++) desc_tag[r] = '0;
    drv = new("tb_dbg_unit", 1_000_000);
    hs = new(drv);
    emodel = new();
    cmodel = new(NUM_QR, NUM_LANES, NUM_RINGS);
    tmodel = new();
    pmodel = new();
    src_reset();
    req = '0;
    req_valid = 1'b0;
    ev = '0;
    jm = '0;
    desc_valid = 1'b0;
    desc_beat = '0;
    desc_data = '0;
    cmd_hdr = '0;
    qr_hdr = '0;
    rep_hdr = '0;
    din = '0;
    od = '0;
    surv = '0;
    rst_n = 1'b0;
    reset_left = 3;
    started = 1'b1;
    if (drv.test_name != "random") drv.fail($sformatf("unknown test %s", drv.test_name));
    for (int unsigned k = 0; k < 60; k++) begin
      p_v   = drv.rnd() % 1001;
      p_r   = drv.rnd() % 1001;
      p_l   = drv.rnd() % 1001;
      p_s   = drv.rnd() % 1001;
      p_job = drv.rnd() % 60;
      repeat (200 + drv.rnd() % 800) @(negedge clk);
      if (drv.rnd() % 12 == 0) begin
        reset_left = 1 + drv.rnd() % 3;
        resets++;
        while (reset_left > 0) @(negedge clk);
      end
    end
    repeat (8) @(negedge clk);
    $display("tb_dbg_unit %s: %0d cycles, %0d answers checked, %0d resets", drv.test_name,
             drv.cycle, checks, resets);
    $display("  counter reads %0d, trace entries compared %0d, events passed %0d, captures %0d",
             cmodel.n_reads, tmodel.n_data, tmodel.n_passed, pmodel.n_out_match);
    $display("  JM_TILES cycles %0d, QR_TILES %0d, ARM %0d, matches %0d, near misses %0d %0d %0d",
             emodel.n_nonzero[13], emodel.n_nonzero[25], pmodel.n_arm, pmodel.n_in_match,
             pmodel.n_miss[0], pmodel.n_miss[1], pmodel.n_miss[3]);
    $display("  ABORT events dropped (ring not ABORTING) %0d; events per class:", n_abort_dropped);
    for (int unsigned c = 0; c < NCLS; c++) $display("    class %0d: %0d", c, n_cls[c]);
    if (checks == 0 || cmodel.n_reads == 0 || tmodel.n_data == 0) drv.fail("too few answers");
    if (pmodel.n_in_match == 0 || pmodel.n_out_match == 0) drv.fail("no capture");
    if (n_abort_dropped == 0) drv.fail("no ABORT dropped");
    for (int unsigned c = 0; c < NCLS; c++) begin
      if (n_cls[c] == 0) drv.fail($sformatf("class %0d empty", c));
    end
    drv.finish();
  end

endmodule
