// vtm_ring_ctrl_fv: formal properties of vtm_ring_ctrl's state table, bound into the unit for
// SymbiYosys (vtm_ring_ctrl.sby, k-induction) and in simulation. Each property is one expression.
// Every input is free but for the register file's start rule, assumed (m_start_alone, asserted
// at vtm_regs by vtm_regs_chk; checked like an assertion in simulation): enable_set never comes
// with drain_req, abort_req or step_req.
// Properties (specification, chapter "Descriptors and rings", ring state machine): the state is
// one of the six; each change of state is a row of the table: into RUNNING only from IDLE,
// STOPPED or HALTED on a start command (ENABLE = 1 with DRAIN, ABORT and STEP 0); a DRAIN, ABORT
// or STEP write leaves IDLE, STOPPED and HALTED unchanged; into DRAINING only from RUNNING on a
// DRAIN or ENABLE = 0 write; into ABORTING only from RUNNING or DRAINING on an ABORT write; into
// HALTED only from RUNNING or DRAINING with an error pending and nothing in flight; into STOPPED
// only from DRAINING or ABORTING with nothing in flight; ABORTING and DRAINING reach their end
// state in the cycle after nothing of the ring is in flight (no active job, no descriptor read,
// no completion or status write; DRAINING unless an ABORT comes in that cycle); an ABORT write in
// RUNNING or DRAINING with no error pending or arriving moves the ring to ABORTING, also in the
// cycle in which a drain ends; no descriptor fetch and no job start outside RUNNING; while
// ABORTING every busy job context is killed.
// Latency: none (checker). Handshakes: observes the ring's command pulses and outputs.
module vtm_ring_ctrl_fv
  import vtm_pkg::*;
  import vtm_regs_pkg::*;
#(
    parameter int unsigned NumSlots = CTX_PER_RING
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    // Ports of the unit
    input vtm_ring_cmd_t                 cmd_i,
    input vtm_ring_stat_t                stat_o,
    input logic                          fetch_req_o,
    input logic                          gen_start_o,
    input logic           [NumSlots-1:0] kill_o,
    // Internal: busy contexts, error pending, nothing in flight
    input logic           [NumSlots-1:0] ctx_busy_q,
    input logic                          halt_q,
    input logic                          quiet,
    input logic                          err_now
);

  logic            init_q = 1'b1;
  logic            past_ok_q = 1'b0;
  vtm_ring_state_e st;
  vtm_ring_state_e st_q;  // the state in the previous cycle
  vtm_ring_cmd_t   cmd_q;
  logic            halt_prev_q;
  logic            quiet_prev_q;
  logic            abort_prev_q;  // an ABORT write that the table takes (no error pending)
  logic            moved;

  assign st = stat_o.state;
  assign moved = past_ok_q && (st != st_q);

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    past_ok_q <= rst_ni;
    st_q <= st;
    cmd_q <= cmd_i;
    halt_prev_q <= halt_q;
    quiet_prev_q <= quiet;
    abort_prev_q <= cmd_i.abort_req && (st == RING_RUNNING || st == RING_DRAINING) && !halt_q
                    && !err_now;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  p_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    st == RING_IDLE || st == RING_RUNNING || st == RING_DRAINING || st == RING_ABORTING
    || st == RING_STOPPED || st == RING_HALTED);
  p_reset_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_ok_q || st == RING_IDLE);
  m_start_alone :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !(cmd_i.enable_set && (cmd_i.drain_req || cmd_i.abort_req || cmd_i.step_req)));
  p_into_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(moved && st == RING_RUNNING)
    || ((st_q == RING_IDLE || st_q == RING_STOPPED || st_q == RING_HALTED) && cmd_q.enable_set
        && !cmd_q.drain_req && !cmd_q.abort_req && !cmd_q.step_req));
  p_run_cmd_no_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(past_ok_q && (st_q == RING_IDLE || st_q == RING_STOPPED || st_q == RING_HALTED)
      && (cmd_q.drain_req || cmd_q.abort_req || cmd_q.step_req)) || st == st_q);
  p_into_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(moved && st == RING_DRAINING)
    || (st_q == RING_RUNNING && (cmd_q.drain_req || cmd_q.enable_clr) && !halt_prev_q));
  p_into_aborting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(moved && st == RING_ABORTING)
    || ((st_q == RING_RUNNING || st_q == RING_DRAINING) && cmd_q.abort_req && !halt_prev_q));
  p_into_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(moved && st == RING_HALTED)
    || ((st_q == RING_RUNNING || st_q == RING_DRAINING) && halt_prev_q && quiet_prev_q));
  p_into_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(moved && st == RING_STOPPED)
    || ((st_q == RING_DRAINING || st_q == RING_ABORTING) && quiet_prev_q && !halt_prev_q
        || st_q == RING_ABORTING && quiet_prev_q));
  p_never_idle_again :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(moved && st == RING_IDLE));
  p_abort_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(past_ok_q && st_q == RING_ABORTING && quiet_prev_q) || st == RING_STOPPED);
  p_drain_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(past_ok_q && st_q == RING_DRAINING && quiet_prev_q && !cmd_q.abort_req)
    || st == RING_STOPPED || st == RING_HALTED);
  p_abort_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(past_ok_q && abort_prev_q) || st == RING_ABORTING);
  p_fetch_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fetch_req_o || st == RING_RUNNING);
  p_start_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gen_start_o || st == RING_RUNNING);
  p_abort_kills :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    st != RING_ABORTING || kill_o == ctx_busy_q);

  c_abort_from_draining :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    moved && st == RING_ABORTING && st_q == RING_DRAINING);
  c_halted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) moved && st == RING_HALTED);
  c_step_in_halted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    past_ok_q && st_q == RING_HALTED && cmd_q.step_req && cmd_q.drain_req);
  c_stopped_after_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    moved && st == RING_STOPPED && st_q == RING_ABORTING);

endmodule

bind vtm_ring_ctrl vtm_ring_ctrl_fv u_vtm_ring_ctrl_fv (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cmd_i      (cmd_i),
    .stat_o     (stat_o),
    .fetch_req_o(fetch_req_o),
    .gen_start_o(gen_start_o),
    .kill_o     (kill_o),
    .ctx_busy_q (ctx_busy_q),
    .halt_q     (halt_q),
    .quiet      (quiet),
    .err_now    (err_now)
);
