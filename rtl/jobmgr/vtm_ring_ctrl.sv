// vtm_ring_ctrl: state machine, job contexts and completion of one descriptor ring.
// Function: ring states IDLE, RUNNING, DRAINING, ABORTING, STOPPED, HALTED. While RUNNING it
//   requests the descriptor at its fetch pointer whenever PROD differs and the descriptor buffer
//   is empty (prefetch overlaps the running jobs), and starts a validated descriptor in a free
//   job context (ctx = ring * 2 + slot) when the tile generator is free. Each context counts
//   vectors dispatched minus retired. The head context completes, in ring order, when its tiles
//   are all dispatched (or it was killed) and the count is zero: status write-back if the job
//   asks for it, then CONS, DONE_COUNT and JOB_DONE.
// Errors: the state stays RUNNING or DRAINING while an error is pending and becomes HALTED once
//   nothing of the ring is in flight. A descriptor error leaves CONS at that descriptor; older
//   jobs complete normally. An H/y read or LLR write error kills the failing job (its status is
//   written back, CONS passes it) and kills a younger job of the ring without completing it
//   (CONS stops there). Abort kills every job in a context (ST_ABORTED), then STOPPED. DRAIN and
//   ABORT drop a descriptor that is fetched but not yet in a context (it stays in the ring).
// Latency: doorbell to descriptor request 1 cycle; descriptor result to job start 1 cycle.
// Handshakes: descriptor and status requests are levels granted in the cycle of req_take;
//   everything else is a pulse or a level. The kill mask bits come from flops; the debug
//   events (dbg_o) are combinational pulses.
// Reset: all control state resets; context tags, flags and addresses have enables, no reset.
module vtm_ring_ctrl
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
  import vtm_jm_pkg::*;
#(
    parameter int unsigned RING = 0
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Ring registers
    // Weight, single-step mode and step are used by the dispatcher and the tile generator.
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_ring_cfg_t                            cfg_i,
    input  vtm_ring_cmd_t                            cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    output vtm_ring_stat_t                           stat_o,
    output vtm_ring_evt_t                            evt_o,
    // Descriptor fetch request (to vtm_desc_fetch)
    output logic                                     fetch_req_o,
    output logic            [AXI_AW-1:RING_BASE_LSB] fetch_addr_o,
    input  logic                                     fetch_take_i,
    // Descriptor buffer (vtm_desc_check)
    output logic                                     dc_load_o,
    output logic                                     dc_take_o,
    output logic                                     dc_discard_o,
    input  logic                                     dc_busy_i,
    input  logic                                     dc_full_i,
    input  logic                                     dc_done_i,
    input  vtm_status_e                              dc_status_i,
    input  vtm_desc_flags_t                          dc_flags_i,
    input  logic            [      TAG_STATUS_W-1:0] dc_tag_i,
    // Tile generator (vtm_tile_gen) and dispatches of its tiles
    output logic                                     gen_start_o,
    output logic                                     gen_slot_o,
    output logic                                     gen_stop_o,
    input  logic                                     gen_busy_i,
    input  logic                                     gen_done_i,
    input  logic                                     tile_take_i,
    input  logic            [              YT_W-1:0] tile_nvec_i,
    // Retire and read-error pulses (registered by vtm_job_mgr, every ring sees all)
    input  logic                                     ret_valid_i,
    input  vtm_retire_t                              ret_i,
    input  logic                                     rde_valid_i,
    input  vtm_rd_err_t                              rde_i,
    // Status write-back (to vtm_status_arb) and its acknowledge
    output logic                                     sw_req_o,
    output vtm_status_wr_t                           sw_o,
    input  logic                                     sw_take_i,
    input  logic                                     ack_valid_i,
    input  vtm_status_ack_t                          ack_i,
    // Kill mask bits of the ring's contexts
    output logic            [      CTX_PER_RING-1:0] kill_o,
    // A context is freed (its job completed or was discarded; every tile of it has retired)
    output logic            [      CTX_PER_RING-1:0] ctx_free_o,
    // Job events for the debug unit (combinational pulses, registered there)
    output vtm_jm_dbg_evt_t                          dbg_o
);

  localparam int unsigned NumSlots = CTX_PER_RING;
  localparam logic [CTX_W-1:0] CtxBase = CTX_W'(RING * CTX_PER_RING);
  localparam logic [RING_IDX_W-1:0] IdxOne = 1;
  localparam logic [OUT_CNT_W-1:0] OutZero = '0;
  localparam logic [5:0] StatusOffset = 6'(4 * DW_STATUS);

  if (CTX_PER_RING != 2) begin : gen_slots_check
    $error("vtm_ring_ctrl: the completion order assumes two contexts per ring");
  end

  typedef enum logic [1:0] {
    CMP_IDLE = 2'd0,  // waiting for the head job to complete
    CMP_REQ  = 2'd1,  // status write requested
    CMP_ACK  = 2'd2,  // status write taken, waiting for its acknowledge
    CMP_FIN  = 2'd3   // CONS, DONE_COUNT and events this cycle
  } vtm_cmp_state_e;

  // Ring state.
  vtm_ring_state_e                                                  state_q;
  vtm_ring_state_e                                                  state_d;
  logic                                                             halt_q;
  logic                                                             halt_d;
  vtm_status_e                                                      err_code_q;
  vtm_status_e                                                      err_code_d;
  logic            [            AXI_AW-1:0]                         err_addr_q;
  logic            [            AXI_AW-1:0]                         err_addr_d;
  logic            [        RING_IDX_W-1:0]                         fetch_ptr_q;
  logic            [        RING_IDX_W-1:0]                         fetch_ptr_d;
  logic            [        RING_IDX_W-1:0]                         cons_q;
  logic            [        RING_IDX_W-1:0]                         cons_d;
  logic            [                  31:0]                         done_count_q;
  logic            [AXI_AW-1:RING_BASE_LSB]                         desc_addr_q;
  logic                                                             desc_addr_ok_q;
  logic            [AXI_AW-1:RING_BASE_LSB]                         load_addr_q;
  logic                                                             alloc_q;
  logic                                                             head_q;
  logic                                                             gen_slot_q;
  vtm_cmp_state_e                                                   cmp_q;
  vtm_cmp_state_e                                                   cmp_d;
  vtm_ring_evt_t                                                    evt_q;
  vtm_ring_evt_t                                                    evt_d;
  // Contexts.
  logic            [          NumSlots-1:0]                         ctx_busy_q;
  logic            [          NumSlots-1:0]                         ctx_busy_d;
  logic            [          NumSlots-1:0]                         ctx_disp_q;
  logic            [          NumSlots-1:0]                         ctx_disp_d;
  logic            [          NumSlots-1:0]                         ctx_killed_q;
  logic            [          NumSlots-1:0]                         ctx_killed_d;
  logic            [          NumSlots-1:0]                         ctx_discard_q;
  logic            [          NumSlots-1:0]                         ctx_discard_d;
  vtm_status_e     [          NumSlots-1:0]                         ctx_status_q;
  vtm_status_e     [          NumSlots-1:0]                         ctx_status_d;
  logic            [          NumSlots-1:0][         OUT_CNT_W-1:0] ctx_out_q;
  logic            [          NumSlots-1:0][         OUT_CNT_W-1:0] ctx_out_d;
  vtm_desc_flags_t [          NumSlots-1:0]                         ctx_flags_q;
  logic            [          NumSlots-1:0][      TAG_STATUS_W-1:0] ctx_tag_q;
  logic            [          NumSlots-1:0][AXI_AW-1:RING_BASE_LSB] ctx_addr_q;
  // Events of this cycle.
  logic                                                             active;
  logic                                                             accepting;
  logic                                                             err_now;
  logic                                                             quiet;
  logic                                                             abort_ev;
  logic                                                             drain_ev;
  logic                                                             desc_err;
  logic            [          NumSlots-1:0]                         rd_err;
  logic            [          NumSlots-1:0]                         wr_err;
  logic            [          NumSlots-1:0]                         fail;
  logic                                                             fail_any;
  logic                                                             fail_slot;
  logic                                                             ack_hit;
  logic                                                             ack_err;
  logic                                                             kill_young;
  logic                                                             start;
  logic                                                             head_done;
  logic                                                             head_free;
  logic                                                             finish;
  logic                                                             stop_now;
  logic                                                             start_ring;

  // ---------------------------------------------------------------------------------------------
  // Events.
  // ---------------------------------------------------------------------------------------------
  assign active = (state_q == RING_RUNNING) || (state_q == RING_DRAINING);
  // New descriptors are taken only while RUNNING without a pending error; a descriptor that
  // arrives after DRAIN, ABORT or an error is discarded and stays in the ring.
  assign accepting = (state_q == RING_RUNNING) && !halt_q;
  assign desc_err = dc_done_i && (dc_status_i != ST_OK) && accepting;
  assign err_now = fail_any || ack_err || desc_err;
  // With an error pending (or arriving) ABORT, DRAIN and ENABLE = 0 have no effect.
  assign abort_ev = cmd_i.abort_req && active && !halt_q && !err_now;
  assign drain_ev  = (cmd_i.drain_req || cmd_i.enable_clr) && (state_q == RING_RUNNING) &&
      !halt_q && !err_now;
  assign ack_hit = ack_valid_i && (ack_i.ring == RING_W'(RING)) && (cmp_q == CMP_ACK);
  assign ack_err = ack_hit && ack_i.err;

  // Errors of a context count once, and not after its completion has started.
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic open;
      open = ctx_busy_q[s] && !ctx_killed_q[s] && !((head_q == s[0]) && (cmp_q != CMP_IDLE));
      rd_err[s] = rde_valid_i && (rde_i.ctx == (CtxBase | CTX_W'(s))) && open;
      wr_err[s] = ret_valid_i && ret_i.err && (ret_i.ctx == (CtxBase | CTX_W'(s))) && open;
      fail[s] = rd_err[s] | wr_err[s];
    end
    fail_any   = (fail != '0);
    fail_slot  = fail[head_q] ? head_q : ~head_q;
    // A failure of the head job, or a failed status write, ends the younger job without
    // completing it: it is fetched again when the ring is re-enabled.
    kill_young = (fail_any && (fail_slot == head_q)) || ack_err;
  end

  // All jobs of the ring completed and no descriptor read outstanding.
  assign quiet = (ctx_busy_q == '0) && !dc_busy_i && !dc_full_i && (cmp_q == CMP_IDLE);

  // ---------------------------------------------------------------------------------------------
  // Ring state, halt record and pointers.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d    = state_q;
    stop_now   = 1'b0;
    start_ring = 1'b0;
    case (state_q)
      RING_IDLE, RING_STOPPED, RING_HALTED: begin
        if (cmd_i.enable_set) begin
          start_ring = 1'b1;
          state_d    = RING_RUNNING;
        end
      end
      // An error keeps the state (RUNNING or DRAINING) until nothing of the ring is in flight.
      RING_RUNNING: begin
        if (halt_q && quiet) begin
          stop_now = 1'b1;
          state_d  = RING_HALTED;
        end else if (abort_ev) begin
          state_d = RING_ABORTING;
        end else if (drain_ev) begin
          state_d = RING_DRAINING;
        end
      end
      // ABORT before the end of the drain (the state table's order): an ABORT in the cycle in
      // which the drain ends still passes through ABORTING and records ST_ABORTED. abort_ev
      // needs no error pending, so the HALTED case is not affected.
      RING_DRAINING: begin
        if (abort_ev) begin
          state_d = RING_ABORTING;
        end else if (quiet) begin
          stop_now = 1'b1;
          state_d  = halt_q ? RING_HALTED : RING_STOPPED;
        end
      end
      RING_ABORTING: begin
        if (quiet) begin
          stop_now = 1'b1;
          state_d  = RING_STOPPED;
        end
      end
      default: begin
        state_d = RING_IDLE;
      end
    endcase
  end

  // The first error of a run is recorded (oldest job first when several arrive together);
  // errors while ABORTING are not. A completed abort records ST_ABORTED and keeps ERR_ADDR.
  always_comb begin
    halt_d     = halt_q;
    err_code_d = err_code_q;
    err_addr_d = err_addr_q;
    if (stop_now && (state_q == RING_ABORTING)) begin
      err_code_d = ST_ABORTED;
    end
    if (!halt_q && active) begin
      if (ack_err) begin
        halt_d     = 1'b1;
        err_code_d = ST_WR_ERR;
        err_addr_d = {ctx_addr_q[head_q], StatusOffset};
      end else if (fail_any) begin
        halt_d = 1'b1;
        err_code_d = rd_err[fail_slot] ? ST_RD_ERR : ST_WR_ERR;
        err_addr_d = rd_err[fail_slot] ? rde_i.addr : ret_i.addr;
      end else if (desc_err) begin
        halt_d     = 1'b1;
        err_code_d = dc_status_i;
        err_addr_d = {load_addr_q, {RING_BASE_LSB{1'b0}}};
      end
    end
    if (start_ring) begin
      halt_d = 1'b0;
    end
  end

  // Fetch pointer: advanced per descriptor request, set to CONS when the ring is enabled. A SIZE
  // write (ring not active) sets both indices to 0.
  always_comb begin
    logic [RING_IDX_W-1:0] fetch_inc;
    logic [RING_IDX_W-1:0] cons_inc;
    fetch_inc   = fetch_ptr_q + IdxOne;
    cons_inc    = cons_q + IdxOne;
    fetch_ptr_d = fetch_ptr_q;
    cons_d      = cons_q;
    if (fetch_take_i) begin
      fetch_ptr_d = (fetch_inc == cfg_i.size) ? '0 : fetch_inc;
    end
    if (finish) begin
      cons_d = (cons_inc == cfg_i.size) ? '0 : cons_inc;
    end
    if (start_ring) begin
      fetch_ptr_d = cons_q;
    end
    if (cmd_i.idx_clr) begin
      fetch_ptr_d = '0;
      cons_d      = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= RING_IDLE;
      halt_q       <= 1'b0;
      err_code_q   <= ST_PENDING;
      err_addr_q   <= '0;
      fetch_ptr_q  <= '0;
      cons_q       <= '0;
      done_count_q <= '0;
      alloc_q      <= 1'b0;
      head_q       <= 1'b0;
      gen_slot_q   <= 1'b0;
    end else begin
      state_q     <= state_d;
      halt_q      <= halt_d;
      err_code_q  <= err_code_d;
      err_addr_q  <= err_addr_d;
      fetch_ptr_q <= fetch_ptr_d;
      cons_q      <= cons_d;
      if (finish) begin
        done_count_q <= done_count_q + 32'd1;
      end
      if (start) begin
        alloc_q    <= ~alloc_q;
        gen_slot_q <= alloc_q;
      end
      if (head_free) begin
        head_q <= ~head_q;
      end
    end
  end

  // Descriptor addresses: the next fetch (base + index * 64, registered, so a request waits one
  // cycle after the fetch pointer moved) and the one in the buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_addr_ok_q <= 1'b0;
    end else begin
      desc_addr_ok_q <= (fetch_ptr_d == fetch_ptr_q);
    end
  end

  always_ff @(posedge clk_i) begin
    desc_addr_q <= cfg_i.base + (AXI_AW - RING_BASE_LSB)'(fetch_ptr_q);
    if (fetch_take_i) begin
      load_addr_q <= desc_addr_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Descriptor requests and job start.
  // ---------------------------------------------------------------------------------------------
  assign fetch_req_o  = (state_q == RING_RUNNING) && !halt_q && !dc_busy_i && !dc_full_i &&
      desc_addr_ok_q && (fetch_ptr_q != cfg_i.prod);
  assign fetch_addr_o = desc_addr_q;
  assign dc_load_o = fetch_take_i;

  assign start = dc_full_i && accepting && !gen_busy_i && !ctx_busy_q[alloc_q] && !abort_ev &&
      !fail_any && !ack_err;
  assign dc_take_o = start;
  assign dc_discard_o = dc_full_i && !accepting;
  assign gen_start_o = start;
  assign gen_slot_o = alloc_q;
  assign gen_stop_o = ctx_busy_q[gen_slot_q] && ctx_killed_q[gen_slot_q];

  // ---------------------------------------------------------------------------------------------
  // Contexts: allocation, kills, dispatched-minus-retired counts.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ctx_busy_d    = ctx_busy_q;
    ctx_disp_d    = ctx_disp_q;
    ctx_killed_d  = ctx_killed_q;
    ctx_discard_d = ctx_discard_q;
    ctx_status_d  = ctx_status_q;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic kill_abort;
      logic kill_disc;
      kill_abort = abort_ev && ctx_busy_q[s];
      kill_disc  = kill_young && ctx_busy_q[s] && (head_q != s[0]);
      if (gen_done_i && (gen_slot_q == s[0])) begin
        ctx_disp_d[s] = 1'b1;
      end
      if (kill_abort || fail[s] || kill_disc) begin
        ctx_killed_d[s] = 1'b1;
      end
      if (kill_disc) begin
        ctx_discard_d[s] = 1'b1;
      end
      if (ctx_status_q[s] == ST_OK) begin
        if (fail[s]) begin
          ctx_status_d[s] = rd_err[s] ? ST_RD_ERR : ST_WR_ERR;
        end else if (kill_abort) begin
          ctx_status_d[s] = ST_ABORTED;
        end
      end
      if (head_free && (head_q == s[0])) begin
        ctx_busy_d[s] = 1'b0;
      end
      if (start && (alloc_q == s[0])) begin
        ctx_busy_d[s]    = 1'b1;
        ctx_disp_d[s]    = 1'b0;
        ctx_killed_d[s]  = 1'b0;
        ctx_discard_d[s] = 1'b0;
        ctx_status_d[s]  = ST_OK;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic [OUT_CNT_W-1:0] add;
      logic [OUT_CNT_W-1:0] sub;
      add = (tile_take_i && (gen_slot_q == s[0])) ? OUT_CNT_W'(tile_nvec_i) : '0;
      sub = (ret_valid_i && (ret_i.ctx == (CtxBase | CTX_W'(s)))) ? OUT_CNT_W'(ret_i.nvec) : '0;
      ctx_out_d[s] = ctx_out_q[s] + add - sub;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_busy_q    <= '0;
      ctx_disp_q    <= '0;
      ctx_killed_q  <= '0;
      ctx_discard_q <= '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        ctx_status_q[s] <= ST_OK;
      end
      ctx_out_q <= '0;
    end else begin
      ctx_busy_q    <= ctx_busy_d;
      ctx_disp_q    <= ctx_disp_d;
      ctx_killed_q  <= ctx_killed_d;
      ctx_discard_q <= ctx_discard_d;
      ctx_status_q  <= ctx_status_d;
      ctx_out_q     <= ctx_out_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (start && (alloc_q == s[0])) begin
        ctx_flags_q[s] <= dc_flags_i;
        ctx_tag_q[s]   <= dc_tag_i;
        ctx_addr_q[s]  <= load_addr_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Completion of the head job, in ring order.
  // ---------------------------------------------------------------------------------------------
  assign head_done = ctx_busy_q[head_q] && (ctx_disp_q[head_q] || ctx_killed_q[head_q]) &&
      (ctx_out_q[head_q] == OutZero);
  assign finish = (cmp_q == CMP_FIN);
  assign head_free = finish || ((cmp_q == CMP_IDLE) && head_done && ctx_discard_q[head_q]);

  always_comb begin
    for (int unsigned s = 0; s < CTX_PER_RING; s++) begin
      ctx_free_o[s] = head_free && (head_q == s[0]);
    end
  end

  always_comb begin
    cmp_d = cmp_q;
    case (cmp_q)
      CMP_IDLE: begin
        if (head_done && !ctx_discard_q[head_q]) begin
          cmp_d = ctx_flags_q[head_q].wb ? CMP_REQ : CMP_FIN;
        end
      end
      CMP_REQ: begin
        if (sw_take_i) begin
          cmp_d = CMP_ACK;
        end
      end
      CMP_ACK: begin
        if (ack_hit) begin
          cmp_d = CMP_FIN;
        end
      end
      CMP_FIN: begin
        cmp_d = CMP_IDLE;
      end
      default: begin
        cmp_d = CMP_IDLE;
      end
    endcase
  end

  always_comb begin
    evt_d = '0;
    evt_d.job_done = finish && (ctx_status_q[head_q] == ST_OK) && ctx_flags_q[head_q].irq;
    evt_d.job_err = stop_now && (halt_q || (state_q == RING_ABORTING));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q <= CMP_IDLE;
      evt_q <= '0;
    end else begin
      cmp_q <= cmp_d;
      evt_q <= evt_d;
    end
  end

  // Status word: [3:0] status, [15:8] zero, [31:16] job tag.
  always_comb begin
    sw_o      = '0;
    sw_o.addr = {ctx_addr_q[head_q], StatusOffset};
    sw_o.data = {ctx_tag_q[head_q], 8'h00, 4'h0, ctx_status_q[head_q]};
    sw_o.ring = RING_W'(RING);
  end
  assign sw_req_o = (cmp_q == CMP_REQ);

  // ---------------------------------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    stat_o            = '0;
    stat_o.state      = state_q;
    stat_o.cons       = cons_q;
    stat_o.err_code   = err_code_q;
    stat_o.err_addr   = err_addr_q;
    stat_o.done_count = done_count_q;
  end

  assign evt_o  = evt_q;
  assign kill_o = ctx_busy_q & ctx_killed_q;

  always_comb begin
    dbg_o             = '0;
    dbg_o.start       = start;
    dbg_o.start_ctx   = CtxBase | CTX_W'(alloc_q);
    dbg_o.start_tag   = dc_tag_i;
    dbg_o.done        = finish;
    dbg_o.done_tag    = ctx_tag_q[head_q];
    dbg_o.done_status = ctx_status_q[head_q];
    dbg_o.derr        = desc_err;
    dbg_o.derr_tag    = dc_tag_i;
    dbg_o.derr_status = dc_status_i;
    dbg_o.abort_acc   = abort_ev;
  end

endmodule
