// jm_wr_model: model of the write DMA at the job manager's ports (chapter "Interfaces between
//   units", vtm_retire_t, vtm_status_wr_t, vtm_status_ack_t).
// Function: retires the vectors that the distributor model handed over (tb_jobmgr_pkg::ret_q)
//   after a random delay, in chunks of one or more vectors of a tile, one retire pulse per cycle
//   at most, none while wr_hold. Takes status writes with a random ready (status_pct percent)
//   and answers each with an acknowledge 2 to 10 cycles later, in order; the acknowledge
//   carries err when the test armed a status write error for that ring (once per arming). An
//   armed write error (wr_err_arm_i pulse, ring wr_err_ring_i) sets err, with a random AWADDR,
//   on the next retire of a context of that ring.
// Checks: a status write that is not 4-byte aligned or names a ring at or above NUM_RINGS.
// Latency: see above.
// Handshakes: status write valid/ready; retire and acknowledge pulses.
module jm_wr_model
  import vtm_pkg::*;
  import tb_jobmgr_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 8
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Retire pulses
    output logic            retire_valid_o,
    output vtm_retire_t     retire_o,
    // Status writes and acknowledges
    input  logic            status_valid_i,
    output logic            status_ready_o,
    input  vtm_status_wr_t  status_i,
    output logic            ack_valid_o,
    output vtm_status_ack_t ack_o,
    // Controls
    input  logic            wr_hold_i,
    input  int unsigned     status_pct_i,
    input  int unsigned     st_err_ring_i,
    input  logic            st_err_arm_i,
    input  int unsigned     wr_err_ring_i,
    input  logic            wr_err_arm_i,
    output int unsigned     errors_o
);

  jm_ret_t         cur;
  bit              cur_valid;
  longint          cur_due;
  vtm_status_ack_t ack_q     [$];
  longint          ack_due   [$];
  longint          cycle;
  bit              st_armed;
  bit              wr_armed;

  initial begin
    errors_o = 0;
    cycle = 0;
    cur_valid = 1'b0;
    cur_due = 0;
    st_armed = 1'b0;
    wr_armed = 1'b0;
    retire_valid_o = 1'b0;
    retire_o = '0;
    status_ready_o = 1'b0;
    ack_valid_o = 1'b0;
    ack_o = '0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_q.delete();
      cur_valid = 1'b0;
      ack_q.delete();
      ack_due.delete();
      st_armed = 1'b0;
      wr_armed = 1'b0;
      retire_valid_o <= 1'b0;
      status_ready_o <= 1'b0;
      ack_valid_o    <= 1'b0;
    end else begin
      cycle++;
      if (st_err_arm_i) st_armed = 1'b1;
      if (wr_err_arm_i) wr_armed = 1'b1;
      // Retire.
      retire_valid_o <= 1'b0;
      if (!cur_valid && ret_q.size() != 0) begin
        cur = ret_q.pop_front();
        cur_valid = 1'b1;
        cur_due = cycle + ($urandom % 12);
      end
      if (cur_valid && !wr_hold_i && cur_due <= cycle) begin
        vtm_retire_t r;
        int unsigned n;
        n = 1 + ($urandom % cur.nvec);
        r.ctx = CTX_W'(cur.ctx);
        r.nvec = RETIRE_CNT_W'(n);
        r.addr = {$urandom, $urandom};
        r.err = wr_armed && (cur.ctx / 2 == wr_err_ring_i);
        if (r.err) wr_armed = 1'b0;
        retire_valid_o <= 1'b1;
        retire_o <= r;
        cur.nvec -= n;
        if (cur.nvec == 0) cur_valid = 1'b0;
      end
      // Status writes.
      if (status_valid_i && status_ready_o) begin
        vtm_status_ack_t a;
        if (status_i.addr[1:0] != 0 || int'(status_i.ring) >= NUM_RINGS) begin
          $display("ERROR: wr model: status write at %h for ring %0d", status_i.addr,
                   status_i.ring);
          errors_o++;
        end
        a.ring = status_i.ring;
        a.err  = st_armed && int'(status_i.ring) == int'(st_err_ring_i);
        if (a.err) st_armed = 1'b0;
        ack_q.push_back(a);
        ack_due.push_back(cycle + 2 + ($urandom % 9));
      end
      status_ready_o <= ($urandom % 100) < status_pct_i;
      ack_valid_o <= 1'b0;
      if (ack_q.size() != 0 && ack_due[0] <= cycle) begin
        ack_valid_o <= 1'b1;
        ack_o <= ack_q.pop_front();
        void'(ack_due.pop_front());
      end
    end
  end

  // Vectors handed over and not yet retired (for the tests' waits).
  function automatic int unsigned pending();
    return ret_q.size() + (cur_valid ? 1 : 0);
  endfunction

endmodule
