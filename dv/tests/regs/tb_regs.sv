// tb_regs: unit testbench of the APB crossing (vtm_apb_cdc) feeding the register file (vtm_regs)
// (doc/registers.rst; unit pages "vtm_regs (Register file)" and "vtm_apb_cdc (APB clock-domain
// crossing)"; integration guide "Resets" and "Clock domain crossing").
// Function: two free-running clocks (APB and core, half periods and APB phase from +PCLK_HALF_PS,
//   +CLK_HALF_PS, +PCLK_PHASE_PS), the two units as vtm_top connects them with their bound
//   checkers, an APB4 requester, a core-side driver of the job manager's ring state and event
//   inputs and of the debug unit's interrupt pulses, a stand-in for the debug unit's registered
//   answer, and the reference model regs_model. Checked:
//   - every core cycle after reset: the ring configuration and control pulses, LLR_INV, the AXI
//     attributes and the four interrupt outputs against the model, and vtm_regs' response in the
//     cycle after each request;
//   - every request that reaches the core domain against the APB transfer issued (exactly one
//     request per transfer, same write flag, address, write data and strobes; strobes 0 on a
//     read);
//   - every APB transfer's PRDATA and PSLVERR against the model's answer for its request.
//   The test named by +TEST= (regs_map, regs_random, regs_reset, regs_ctrl_start) seeded by
//   +SEED= runs; a cycle watchdog (+MAX_CYCLES= core cycles, default 2,000,000) and a
//   per-transfer limit of APB cycles fail a test that hangs. +TRACE prints every transfer.
//   Prints TEST PASSED or TEST FAILED.
// Latency: none (testbench).
// Handshakes: APB4 on pclk; register request pulse and next-cycle response on clk.
module tb_regs
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import tb_regs_pkg::*;
#(
    parameter int unsigned NUM_QR        = 2,
    parameter int unsigned NUM_LANES     = 4,
    parameter int unsigned K_MAX         = 16,
    parameter vtm_mod_e    MOD_MAX       = MOD_QAM256,
    parameter int unsigned NUM_RINGS     = 8,
    parameter int unsigned AXI_DW        = 128,
    parameter int unsigned TRACE_DEPTH   = 2048,
    parameter int unsigned REORDER_DEPTH = 128
);

  localparam int unsigned MaxRings = regs_model::MAX_RINGS;
  localparam int unsigned XferLimit = 400;  // APB cycles from setup to PREADY

  // ---------------------------------------------------------------------------------------------
  // Clocks and resets. The resets are the synchronised resets of the two domains: asserted at
  // any time, released at a falling edge of the own clock.
  // ---------------------------------------------------------------------------------------------
  logic pclk;
  logic clk;
  logic presetn;
  logic rst_n;
  int unsigned pclk_half_ps;
  int unsigned clk_half_ps;
  int unsigned pclk_phase_ps;

  initial begin
    if (!$value$plusargs("PCLK_HALF_PS=%d", pclk_half_ps)) pclk_half_ps = 5000;
    if (!$value$plusargs("CLK_HALF_PS=%d", clk_half_ps)) clk_half_ps = 1000;
    if (!$value$plusargs("PCLK_PHASE_PS=%d", pclk_phase_ps)) pclk_phase_ps = 300;
    clk  = 1'b0;
    pclk = 1'b0;
    fork
      forever #(clk_half_ps * 1ps) clk = ~clk;
      begin
        #(pclk_phase_ps * 1ps);
        forever #(pclk_half_ps * 1ps) pclk = ~pclk;
      end
    join
  end

  // ---------------------------------------------------------------------------------------------
  // The units under test.
  // ---------------------------------------------------------------------------------------------
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic           [   APB_AW-1:0] paddr;
  logic           [   APB_DW-1:0] pwdata;
  logic           [   APB_SW-1:0] pstrb;
  logic           [          2:0] pprot;
  logic           [   APB_DW-1:0] prdata;
  logic                           pready;
  logic                           pslverr;

  logic                           cdc_regs_req_valid;
  vtm_reg_req_t                   cdc_regs_req;
  vtm_reg_rsp_t                   regs_cdc_rsp;
  vtm_reg_rsp_t                   dbg_regs_rsp;
  vtm_ring_cfg_t  [NUM_RINGS-1:0] ring_cfg;
  vtm_ring_cmd_t  [NUM_RINGS-1:0] ring_cmd;
  logic                           llr_inv;
  logic                           cg_dis;
  vtm_ring_stat_t [NUM_RINGS-1:0] ring_stat;
  vtm_ring_evt_t  [NUM_RINGS-1:0] ring_evt;
  logic                           cnt_ovf;
  logic                           trace_full;
  logic           [          3:0] arcache;
  logic           [          2:0] arprot;
  logic           [          3:0] awcache;
  logic           [          2:0] awprot;
  logic                           irq_done;
  logic                           irq_error;
  logic                           irq_cnt_ovf;
  logic                           irq_trace_full;

  vtm_apb_cdc u_cdc (
      .pclk_i              (pclk),
      .presetn_i           (presetn),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (pstrb),
      .pprot_i             (pprot),
      .prdata_o            (prdata),
      .pready_o            (pready),
      .pslverr_o           (pslverr),
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cdc_regs_req_valid_o(cdc_regs_req_valid),
      .cdc_regs_req_o      (cdc_regs_req),
      .regs_cdc_rsp_i      (regs_cdc_rsp)
  );

  vtm_regs #(
      .NUM_QR       (NUM_QR),
      .NUM_LANES    (NUM_LANES),
      .K_MAX        (K_MAX),
      .MOD_MAX      (MOD_MAX),
      .NUM_RINGS    (NUM_RINGS),
      .AXI_DW       (AXI_DW),
      .TRACE_DEPTH  (TRACE_DEPTH),
      .REORDER_DEPTH(REORDER_DEPTH)
  ) u_regs (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cdc_regs_req_valid_i (cdc_regs_req_valid),
      .cdc_regs_req_i       (cdc_regs_req),
      .regs_cdc_rsp_o       (regs_cdc_rsp),
      .dbg_regs_rsp_i       (dbg_regs_rsp),
      .regs_jm_ring_cfg_o   (ring_cfg),
      .regs_jm_ring_cmd_o   (ring_cmd),
      .regs_jm_llr_inv_o    (llr_inv),
      .regs_cg_dis_o        (cg_dis),
      .jm_regs_ring_stat_i  (ring_stat),
      .jm_regs_ring_evt_i   (ring_evt),
      .dbg_regs_cnt_ovf_i   (cnt_ovf),
      .dbg_regs_trace_full_i(trace_full),
      .regs_axi_arcache_o   (arcache),
      .regs_axi_arprot_o    (arprot),
      .regs_axi_awcache_o   (awcache),
      .regs_axi_awprot_o    (awprot),
      .irq_done_o           (irq_done),
      .irq_error_o          (irq_error),
      .irq_cnt_ovf_o        (irq_cnt_ovf),
      .irq_trace_full_o     (irq_trace_full)
  );

  // ---------------------------------------------------------------------------------------------
  // Shared state of the testbench.
  // ---------------------------------------------------------------------------------------------
  regs_model       model;
  int unsigned     errors;
  int unsigned     seed;
  int unsigned     max_cycles;
  longint unsigned core_cycle;
  longint unsigned apb_cycle;
  bit              started;  // the first reset has been applied in both domains

  // xorshift32 streams: the same sequence on every simulator for a given SEED.
  int unsigned     rng_test;
  int unsigned     rng_core;
  int unsigned     rng_apb;

  function automatic int unsigned xs(ref int unsigned s);
    s = s ^ (s << 13);
    s = s ^ (s >> 17);
    s = s ^ (s << 5);
    return s;
  endfunction

  function automatic int unsigned rnd();
    return xs(rng_test);
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rnd() % 100) < pct;
  endfunction

  task automatic fail(string msg);
    $display("TEST ERROR: core cycle %0d, APB cycle %0d: %s", core_cycle, apb_cycle, msg);
    errors++;
    if (errors >= 20) begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_regs: too many errors");
    end
  endtask

  // Reset requests of the test: assertion is immediate (asynchronous), release waits for the
  // next falling edge of the domain's clock.
  bit           core_rel_req;
  bit           apb_rel_req;
  // Transfers lost by a reset: from a reset assertion until resume(), no request or response is
  // matched (the model still follows every request that reaches the core domain).
  bit           ignore_xfer;
  int unsigned  n_resets_both;
  int unsigned  n_resets_core;
  int unsigned  n_resets_apb;
  int unsigned  n_req_apb_rst;  // register requests in the core domain during an APB reset

  // Requester to core monitor: transfers issued; core monitor to requester: expected answers.
  apb_xfer_t    issue_q                                                                    [$];
  vtm_reg_rsp_t exp_q                                                                      [$];

  // ---------------------------------------------------------------------------------------------
  // APB4 requester (falling edge of pclk: drives the next setup or access phase, and sees PREADY
  // before the rising edge that completes the transfer).
  // ---------------------------------------------------------------------------------------------
  typedef enum int unsigned {
    APB_IDLE,
    APB_GAP,
    APB_ACCESS,
    APB_DONE
  } apb_st_e;

  apb_st_e apb_st;
  apb_xfer_t todo_q[$];
  apb_xfer_t cur;
  int unsigned gap_left;
  int unsigned wait_cycles;
  int unsigned next_id;
  int unsigned done_id;
  logic [31:0] done_rdata;
  bit done_err;
  bit done_lost;
  int unsigned n_xfer;
  int unsigned n_lost;
  int unsigned max_wait;
  int unsigned b2b;  // transfers whose setup phase followed the previous completion directly
  bit trace_xfer;  // +TRACE: print every transfer

  task automatic apb_drive_setup(apb_xfer_t x);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = x.write;
    paddr   = x.addr;
    pwdata  = x.wdata;
    pstrb   = x.write ? x.strb : 4'b0000;  // APB4: PSTRB low on a read
    pprot   = x.prot;
    issue_q.push_back(x);
    wait_cycles = 0;
  endtask

  task automatic apb_complete(bit lost);
    vtm_reg_rsp_t e;
    n_xfer++;
    done_rdata = prdata;
    done_err   = pslverr;
    done_lost  = lost;
    if (lost) begin
      n_lost++;
    end else if (!ignore_xfer) begin
      if (exp_q.size() == 0) begin
        fail($sformatf(
             "APB %s 0x%03h completed with no request seen in the core domain",
             cur.write ? "write" : "read",
             cur.addr
             ));
      end else begin
        e = exp_q.pop_front();
        if (exp_q.size() != 0) begin
          fail($sformatf(
               "APB 0x%03h: %0d further answers in the core domain", cur.addr, exp_q.size()));
          exp_q.delete();
        end
        if (pslverr !== e.slverr || (!cur.write && prdata !== e.rdata)) begin
          fail($sformatf(
               {
                 "APB %s 0x%03h wdata %08h strb %b: PRDATA %08h PSLVERR %b, ", "expected %08h %b"
               },
               cur.write ? "write" : "read",
               cur.addr,
               cur.wdata,
               cur.strb,
               prdata,
               pslverr,
               e.rdata,
               e.slverr
               ));
        end
      end
    end
    if (trace_xfer) begin
      $display("core cycle %0d: APB %s 0x%03h wdata %08h strb %b: %08h %b%s", core_cycle,
               cur.write ? "write" : "read", cur.addr, cur.wdata, cur.write ? cur.strb : 4'h0,
               prdata, pslverr, lost ? " (lost)" : "");
    end
    done_id = cur.id;
  endtask

  initial begin
    apb_st = APB_IDLE;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    next_id = 1;
    done_id = 0;
    n_xfer = 0;
    n_lost = 0;
    max_wait = 0;
    b2b = 0;
    apb_cycle = 0;
  end

  always @(negedge pclk) begin
    apb_cycle++;
    if (!presetn) begin
      if (started && pready !== 1'b0) fail($sformatf("PREADY %b during the APB reset", pready));
      if (apb_st != APB_IDLE && apb_st != APB_GAP) apb_complete(1'b1);
      if (apb_st == APB_GAP) begin
        done_id   = cur.id;
        done_lost = 1'b1;
      end
      psel = 1'b0;
      penable = 1'b0;
      apb_st = APB_IDLE;
      // Transfers not started yet end as lost too.
      while (todo_q.size() != 0) begin
        cur = todo_q.pop_front();
        done_id = cur.id;
        done_lost = 1'b1;
        n_lost++;
      end
      if (apb_rel_req) begin
        presetn = 1'b1;
        apb_rel_req = 1'b0;
      end
    end else begin
      // Stimulus on the idle bus: address, data and strobes change while PSEL is low.
      if (apb_st == APB_IDLE || apb_st == APB_GAP) begin
        paddr  = 12'(xs(rng_apb));
        pwdata = xs(rng_apb);
        pstrb  = 4'(xs(rng_apb));
        pwrite = 1'(xs(rng_apb));
      end
      case (apb_st)
        APB_ACCESS: begin
          penable = 1'b1;
          wait_cycles++;
          if (wait_cycles > max_wait) max_wait = wait_cycles;
          if (pready === 1'b1) begin
            apb_complete(1'b0);
            apb_st = APB_DONE;
          end else if (wait_cycles > XferLimit && !ignore_xfer) begin
            fail($sformatf("APB 0x%03h: no PREADY within %0d APB cycles", cur.addr, XferLimit));
            $display("TEST FAILED (transfer limit)");
            $fatal(1, "tb_regs: transfer hangs");
          end
        end
        APB_DONE: begin
          psel = 1'b0;
          penable = 1'b0;
          apb_st = APB_IDLE;
          if (todo_q.size() != 0 && todo_q[0].gap == 0) b2b++;
        end
        default: ;
      endcase
      if (apb_st == APB_IDLE && todo_q.size() != 0) begin
        cur = todo_q.pop_front();
        gap_left = cur.gap;
        apb_st = APB_GAP;
      end
      if (apb_st == APB_GAP) begin
        if (gap_left == 0) begin
          apb_drive_setup(cur);
          apb_st = APB_ACCESS;
        end else begin
          gap_left--;
        end
      end
    end
  end

  // One transfer, waits for its end. lost: a reset ended it.
  task automatic apb_xfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                          int unsigned gap, output logic [31:0] rdata, output bit err,
                          output bit lost);
    apb_xfer_t x;
    x.write = write;
    x.addr  = addr;
    x.wdata = wdata;
    x.strb  = strb;
    x.prot  = 3'(rnd());
    x.gap   = gap;
    x.id    = next_id++;
    todo_q.push_back(x);
    while (done_id < x.id) @(negedge pclk);
    rdata = done_rdata;
    err   = done_err;
    lost  = done_lost;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb = 4'hF);
    logic [31:0] d;
    bit e;
    bit l;
    apb_xfer(1'b1, addr, wdata, strb, rnd() % 3, d, e, l);
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] d);
    bit e;
    bit l;
    apb_xfer(1'b0, addr, 32'(rnd()), 4'h0, rnd() % 3, d, e, l);
  endtask

  task automatic rd_chk(logic [11:0] addr, logic [31:0] doc_val);
    logic [31:0] d;
    rd(addr, d);
    if (d !== doc_val) begin
      fail($sformatf("read 0x%03h = %08h, register map value %08h", addr, d, doc_val));
    end
  endtask

  // Answers of a write: PSLVERR is returned (also checked against the model).
  task automatic wr_err(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb, output bit err);
    logic [31:0] d;
    bit l;
    apb_xfer(1'b1, addr, wdata, strb, rnd() % 3, d, err, l);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Core domain: checks of the outputs, the request monitor, the job manager's inputs, the
  // debug unit's stand-in and the model, all on the falling edge of clk.
  // ---------------------------------------------------------------------------------------------
  vtm_ring_stat_t stat_set[MaxRings];  // ring state the test wants driven
  int unsigned evt_pct;  // chance of an event pulse per core cycle, percent
  int unsigned stat_pct;  // chance of a random ring state change per core cycle, percent
  int unsigned collide_pct;  // chance of an event in the cycle of a W1C write
  // A single event pulse asked by the test: bit 0 .. 3 IRQ kinds (0 done, 1 err: on ring
  // evt_ring), applied at the next falling edge.
  bit evt_force;
  logic [3:0] evt_force_kind;
  int unsigned evt_force_ring;
  int unsigned irq_high[4];
  vtm_reg_rsp_t dbg_next;
  int unsigned dbg_err_pct;

  always @(posedge clk) dbg_regs_rsp <= dbg_next;

  function automatic int unsigned crnd();
    return xs(rng_core);
  endfunction

  task automatic core_check();
    vtm_ring_cfg_t c;
    logic [3:0] irq;
    for (int r = 0; r < NUM_RINGS; r++) begin
      c = model.cfg(r);
      if (ring_cfg[r] !== c) begin
        fail($sformatf(
             {
               "ring %0d cfg base %h size %h prod %h step %b weight %h bw %b %h %h, ",
               "expected %h %h %h %b %h %b %h %h"
             },
             r,
             ring_cfg[r].base,
             ring_cfg[r].size,
             ring_cfg[r].prod,
             ring_cfg[r].single_step,
             ring_cfg[r].weight,
             ring_cfg[r].bw_en,
             ring_cfg[r].bw_rate,
             ring_cfg[r].bw_burst,
             c.base,
             c.size,
             c.prod,
             c.single_step,
             c.weight,
             c.bw_en,
             c.bw_rate,
             c.bw_burst
             ));
      end
      if (ring_cmd[r] !== model.cmd[r]) begin
        fail($sformatf("ring %0d control pulses %b, expected %b", r, ring_cmd[r], model.cmd[r]));
      end
    end
    if (llr_inv !== model.ctrl[0])
      fail($sformatf("LLR_INV output %b, expected %b", llr_inv, model.ctrl[0]));
    if (cg_dis !== model.ctrl[1])
      fail($sformatf("CG_DIS output %b, expected %b", cg_dis, model.ctrl[1]));
    if ({awprot, awcache, arprot, arcache} !==
        {model.attr[14:12], model.attr[11:8], model.attr[6:4], model.attr[3:0]}) begin
      fail($sformatf(
           "AXI attributes ar %h/%h aw %h/%h, AXI_ATTR %08h",
           arcache,
           arprot,
           awcache,
           awprot,
           model.attr
           ));
    end
    irq = {irq_trace_full, irq_cnt_ovf, irq_error, irq_done};
    if (irq !== model.irq_out) begin
      fail($sformatf("interrupt outputs %b, expected %b", irq, model.irq_out));
    end
    for (int i = 0; i < 4; i++) if (irq[i] === 1'b1) irq_high[i]++;
    if (model.rsp_due && regs_cdc_rsp !== model.rsp) begin
      fail($sformatf(
           "vtm_regs response %08h/%b, expected %08h/%b",
           regs_cdc_rsp.rdata,
           regs_cdc_rsp.slverr,
           model.rsp.rdata,
           model.rsp.slverr
           ));
    end
  endtask

  // The job manager's ring state levels: random changes when stat_pct is set, else as the test
  // sets them.
  task automatic core_drive_stat();
    for (int r = 0; r < MaxRings; r++) begin
      if (stat_pct != 0 && (crnd() % 100) < stat_pct) begin
        stat_set[r].state = vtm_ring_state_e'(crnd() % 6);
        stat_set[r].cons = 16'(crnd());
        stat_set[r].err_code = vtm_status_e'(crnd() % 7);
        stat_set[r].err_addr = {8'(crnd()), 32'(crnd())};
        stat_set[r].done_count = crnd();
        stat_set[r].bw_level = crnd();
      end
    end
    for (int r = 0; r < NUM_RINGS; r++) ring_stat[r] = stat_set[r];
  endtask

  task automatic core_drive_evt(bit w1c_req);
    int unsigned pct;
    pct = w1c_req ? collide_pct : evt_pct;
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_evt[r].job_done = (crnd() % 100) < pct && (crnd() % 4 == 0);
      ring_evt[r].job_err  = (crnd() % 100) < pct && (crnd() % 4 == 0);
    end
    cnt_ovf = (crnd() % 100) < pct && (crnd() % 2 == 0);
    trace_full = (crnd() % 100) < pct && (crnd() % 2 == 0);
    if (evt_force) begin
      if (evt_force_kind[0]) ring_evt[evt_force_ring].job_done = 1'b1;
      if (evt_force_kind[1]) ring_evt[evt_force_ring].job_err = 1'b1;
      if (evt_force_kind[2]) cnt_ovf = 1'b1;
      if (evt_force_kind[3]) trace_full = 1'b1;
      evt_force = 1'b0;
    end
  endtask

  always @(negedge clk) begin
    vtm_ring_stat_t st[MaxRings];
    vtm_ring_evt_t ev[MaxRings];
    vtm_reg_rsp_t e;
    apb_xfer_t x;
    bit w1c_req;
    core_cycle++;
    if (core_cycle > max_cycles) begin
      $display("TEST ERROR: watchdog, test still running after %0d core cycles", max_cycles);
      $display("TEST FAILED (watchdog)");
      $fatal(1, "tb_regs: watchdog");
    end
    if (!rst_n) begin
      model.reset();
      for (int r = 0; r < MaxRings; r++) stat_set[r] = '0;  // the job manager resets too
    end
    if (started) core_check();
    if (!rst_n && core_rel_req) begin
      rst_n = 1'b1;
      core_rel_req = 1'b0;
    end
    if (rst_n) begin
      w1c_req = cdc_regs_req_valid === 1'b1 && cdc_regs_req.write &&
          (cdc_regs_req.addr == 12'h020 || cdc_regs_req.addr == 12'h028 ||
           cdc_regs_req.addr == 12'h02C);
      core_drive_stat();
      core_drive_evt(w1c_req);
      dbg_next.slverr = (crnd() % 100) < dbg_err_pct;
      dbg_next.rdata  = dbg_next.slverr ? 32'h0 : crnd();
      for (int r = 0; r < MaxRings; r++) begin
        st[r] = (r < NUM_RINGS) ? ring_stat[r] : '0;
        ev[r] = (r < NUM_RINGS) ? ring_evt[r] : '0;
      end
      if (cdc_regs_req_valid === 1'b1 && !presetn) begin
        n_req_apb_rst++;
        $display("core cycle %0d: register request w%b 0x%03h %08h %b during the APB reset",
                 core_cycle, cdc_regs_req.write, cdc_regs_req.addr, cdc_regs_req.wdata,
                 cdc_regs_req.strb);
      end
      if (cdc_regs_req_valid === 1'b1) begin
        if (!ignore_xfer) begin
          if (issue_q.size() == 0) begin
            fail($sformatf(
                 "register request %s 0x%03h with no APB transfer",
                 cdc_regs_req.write ? "write" : "read",
                 cdc_regs_req.addr
                 ));
          end else begin
            x = issue_q.pop_front();
            if (cdc_regs_req.write !== x.write || cdc_regs_req.addr !== x.addr ||
                (x.write && (cdc_regs_req.wdata !== x.wdata || cdc_regs_req.strb !== x.strb)) ||
                (!x.write && cdc_regs_req.strb !== 4'b0000)) begin
              fail($sformatf(
                   "register request w%b 0x%03h %08h %b, APB transfer w%b 0x%03h %08h %b",
                   cdc_regs_req.write,
                   cdc_regs_req.addr,
                   cdc_regs_req.wdata,
                   cdc_regs_req.strb,
                   x.write,
                   x.addr,
                   x.wdata,
                   x.strb
                   ));
            end
          end
        end
      end else if (cdc_regs_req_valid !== 1'b0) begin
        fail($sformatf("register request valid %b", cdc_regs_req_valid));
      end
      model.step(cdc_regs_req_valid === 1'b1, cdc_regs_req, st, ev, cnt_ovf, trace_full, dbg_next,
                 e);
      if (cdc_regs_req_valid === 1'b1 && !ignore_xfer) exp_q.push_back(e);
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) ring_evt[r] = '0;
      cnt_ovf = 1'b0;
      trace_full = 1'b0;
    end
  end

  // Ring control pulses seen on the core side since the test last cleared the counts (test
  // regs_ctrl_start): per ring and pulse kind (enable_set, enable_clr, drain, abort, step).
  int unsigned pulse_seen[MaxRings][5];

  task automatic pulse_seen_clear();
    for (int r = 0; r < MaxRings; r++) for (int k = 0; k < 5; k++) pulse_seen[r][k] = 0;
  endtask

  always @(negedge clk) begin
    if (started && rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_cmd[r].enable_set === 1'b1) pulse_seen[r][0]++;
        if (ring_cmd[r].enable_clr === 1'b1) pulse_seen[r][1]++;
        if (ring_cmd[r].drain_req === 1'b1) pulse_seen[r][2]++;
        if (ring_cmd[r].abort_req === 1'b1) pulse_seen[r][3]++;
        if (ring_cmd[r].step_req === 1'b1) pulse_seen[r][4]++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reset control.
  // ---------------------------------------------------------------------------------------------
  // Asserts the named resets now (3 ps after a falling edge of clk, so never on a falling edge
  // of either clock: the half periods and the phase are multiples of 10 ps).
  task automatic assert_reset(bit core, bit apb);
    @(negedge clk);
    #(3ps);
    ignore_xfer = 1'b1;
    if (core) rst_n = 1'b0;
    if (apb) presetn = 1'b0;
  endtask

  task automatic release_resets();
    core_rel_req = !rst_n;
    apb_rel_req  = !presetn;
    while (!rst_n || !presetn) @(negedge clk);
  endtask

  // After both resets: the transfers in flight are gone; matching starts again.
  task automatic resume();
    repeat (4) @(negedge pclk);
    issue_q.delete();
    exp_q.delete();
    ignore_xfer = 1'b0;
  endtask

  // Both resets for a few cycles of the slower clock, then released.
  task automatic reset_both(int unsigned extra);
    assert_reset(1'b1, 1'b1);
    repeat (3 + extra) @(negedge pclk);
    repeat (3 + extra) @(negedge clk);
    release_resets();
    resume();
  endtask

  `include "tb_regs_tests.svh"

  initial begin
    string name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "regs_map";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2000000;
    trace_xfer = $test$plusargs("TRACE");
    rng_test = 32'h2468_ACE1 ^ (seed * 32'h9E37_79B9);
    rng_core = 32'h1357_9BDF ^ (seed * 32'h85EB_CA6B);
    rng_apb = 32'hDEAD_BEEF ^ (seed * 32'hC2B2_AE35);
    if (rng_test == 0) rng_test = 1;
    if (rng_core == 0) rng_core = 1;
    if (rng_apb == 0) rng_apb = 1;
    errors = 0;
    core_cycle = 0;
    started = 1'b0;
    model = new(NUM_QR, NUM_LANES, K_MAX, MOD_MAX, NUM_RINGS, AXI_DW, TRACE_DEPTH, REORDER_DEPTH);
    for (int r = 0; r < MaxRings; r++) stat_set[r] = '0;
    evt_pct = 0;
    stat_pct = 0;
    collide_pct = 0;
    evt_force = 1'b0;
    dbg_err_pct = 25;
    dbg_next = '0;
    ignore_xfer = 1'b1;
    core_rel_req = 1'b0;
    apb_rel_req = 1'b0;
    n_resets_both = 0;
    n_resets_core = 0;
    n_resets_apb = 0;
    n_req_apb_rst = 0;
    foreach (irq_high[i]) irq_high[i] = 0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_evt[r]  = '0;
      ring_stat[r] = '0;
    end
    cnt_ovf = 1'b0;
    trace_full = 1'b0;
    if ((pclk_half_ps % 10) != 0 || (clk_half_ps % 10) != 0 || (pclk_phase_ps % 10) != 0 ||
        pclk_phase_ps == 0) begin
      $display("TEST ERROR: half periods and phase must be non-zero multiples of 10 ps");
      $display("TEST FAILED");
      $fatal(1, "tb_regs: clock set-up");
    end
    // Both resets from time 0 (the flops start from random values).
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (4) @(negedge pclk);
    repeat (4) @(negedge clk);
    started = 1'b1;
    release_resets();
    resume();
    $display("tb_regs %s SEED=%0d NUM_RINGS=%0d APB half period %0d ps, core %0d ps", name, seed,
             NUM_RINGS, pclk_half_ps, clk_half_ps);
    case (name)
      "regs_map": test_map();
      "regs_random": test_random();
      "regs_reset": test_reset();
      "regs_ctrl_start": test_ctrl_start();
      default: fail($sformatf("unknown test %s", name));
    endcase
    repeat (20) @(negedge pclk);
    $display("tb_regs %s: %0d APB transfers (%0d lost to resets, %0d back to back)", name, n_xfer,
             n_lost, b2b);
    $display("  longest access phase %0d APB cycles", max_wait);
    $display("  model: %0d requests (%0d reads, %0d writes, %0d accepted)", model.n_req,
             model.n_rd, model.n_wr, model.n_wr_ok);
    $display("  PSLVERR %0d (%0d unmapped, %0d read-only, %0d refused), %0d debug window",
             model.n_err, model.n_unmapped, model.n_ro_wr, model.n_refused, model.n_dbg);
    $display("  strobes: %0d partial, %0d zero; W1C clears %0d, event with clear %0d, events %0d",
             model.n_part_strb, model.n_zero_strb, model.n_w1c_clr, model.n_collide, model.n_evt);
    $display("  pulses: enable_set %0d enable_clr %0d drain %0d abort %0d step %0d idx_clr %0d",
             model.n_pulse[0], model.n_pulse[1], model.n_pulse[2], model.n_pulse[3],
             model.n_pulse[4], model.n_pulse[5]);
    $display("  cycles with interrupt high: done %0d error %0d cnt_ovf %0d trace_full %0d",
             irq_high[0], irq_high[1], irq_high[2], irq_high[3]);
    $display("  resets: both %0d, core then both %0d, APB then both %0d; %0d errors",
             n_resets_both, n_resets_core, n_resets_apb, errors);
    $display("  register requests in the core domain while the APB domain was in reset: %0d",
             n_req_apb_rst);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_regs failed");
    end
  end

endmodule
