// lane_driver: sends vectors to the lane under the credit protocol: it starts with IN_DEPTH
// credits, spends one per vector (a one-cycle dist_lane_valid pulse) and regains one per
// lane_dist_credit pulse; it never sends without a credit. Gaps between vectors are random when
// gap_max > 0.
class lane_driver;
  virtual tb_lane_if vif;
  mailbox #(lane_item) to_send;
  mailbox #(lane_item) sent;  // to the scoreboard, in send order
  int unsigned in_depth;
  int unsigned credits;
  int unsigned gap_max;
  int unsigned n_sent;
  bit credit_error;

  function new(virtual tb_lane_if vif, int unsigned in_depth, mailbox#(lane_item) sent);
    this.vif = vif;
    this.in_depth = in_depth;
    this.sent = sent;
    to_send = new();
    credits = in_depth;
    gap_max = 0;
    n_sent = 0;
    credit_error = 0;
  endfunction

  task run();
    vif.dist_lane_valid <= 1'b0;
    vif.dist_lane_data  <= '0;
    forever begin
      lane_item it;
      bit send_now;
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        credits = in_depth;
        vif.dist_lane_valid <= 1'b0;
        continue;
      end
      // A credit pulse seen at this edge can be spent from this edge on.
      if (vif.lane_dist_credit) credits++;
      if (credits > in_depth) credit_error = 1;
      send_now = 0;
      if (credits > 0 && to_send.num() > 0) begin
        send_now = (gap_max == 0) || ($urandom % (gap_max + 1) == 0);
      end
      if (send_now) begin
        void'(to_send.try_get(it));
        vif.dist_lane_valid <= 1'b1;
        vif.dist_lane_data  <= it.pack();
        credits--;
        n_sent++;
        sent.put(it);
      end else begin
        vif.dist_lane_valid <= 1'b0;
      end
    end
  endtask
endclass
