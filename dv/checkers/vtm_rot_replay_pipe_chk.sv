// vtm_rot_replay_pipe_chk: concurrent assertions on the rotation replay's pipeline
//   (vtm_rep_pipe), bound into every instance.
// Function: vectors issue on the 4-cycle grid (a multiple of REP_BEATS cycles after the
//   previous issue, or more than REP_T_SPAN cycles after it); the two inputs of each shared
//   processor (R: RE 0 and RE 1; B: IM 1 and IM 3; C: IM 2 and RE 2) are never valid in the
//   same cycle; each row store of the z stage is written and read in turn without overflow
//   (at most its depth of rows waiting, a read only with a row waiting); every issued vector
//   completes, in order, REP_LATENCY cycles after its issue.
module vtm_rot_replay_pipe_chk
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       issue_i,
    input logic       done_i,
    // Inputs of the shared processors
    input logic [1:0] pr_src_i,
    input logic [1:0] pb_src_i,
    input logic [1:0] pc_src_i,
    // z stage: finished rows 0 .. 3
    input logic [3:0] fin_i
);

  localparam int unsigned SinceMax = 1023;
  localparam int unsigned Depth0 = (REP_T_Z3 - REP_T_Z0) / REP_BEATS + 1;
  localparam int unsigned Depth1 = (REP_T_Z3 - REP_T_Z1) / REP_BEATS + 1;
  localparam int unsigned Depth2 = (REP_T_Z3 - REP_T_Z2) / REP_BEATS + 1;
  localparam int unsigned InMax = (REP_LATENCY + REP_BEATS - 1) / REP_BEATS + 1;

  int unsigned since_q;
  int unsigned wait_q[3];
  int unsigned inside_q;
  // Issue cycles of the vectors inside, oldest first, as a cycle count.
  longint unsigned cyc_q;
  longint unsigned issued_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q  <= SinceMax;
      wait_q   <= '{default: 0};
      inside_q <= 0;
      cyc_q    <= 0;
    end else begin
      cyc_q <= cyc_q + 1;
      if (issue_i) begin
        since_q <= 1;
      end else if (since_q < SinceMax) begin
        since_q <= since_q + 1;
      end
      for (int unsigned r = 0; r < 3; r++) begin
        wait_q[r] <= wait_q[r] + 32'(fin_i[r]) - 32'(fin_i[3] && (wait_q[r] != 0));
      end
      inside_q <= inside_q + 32'(issue_i) - 32'(done_i && (inside_q != 0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q.delete();
    end else begin
      if (done_i && (issued_q.size() != 0)) begin
        void'(issued_q.pop_front());
      end
      if (issue_i) begin
        issued_q.push_back(cyc_q);
      end
    end
  end

  a_grid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i |-> (((since_q % REP_BEATS) == 0) || (since_q > REP_T_SPAN)))
  else $error("%m: vector issued %0d cycles after the previous one, off the grid", since_q);

  a_pr_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&pr_src_i))
  else $error("%m: RE 0 and RE 1 beats at processor R in the same cycle");

  a_pb_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&pb_src_i))
  else $error("%m: IM 1 and IM 3 beats at processor B in the same cycle");

  a_pc_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&pc_src_i))
  else $error("%m: IM 2 and RE 2 beats at processor C in the same cycle");

  a_zrow_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fin_i[3] |-> ((wait_q[0] != 0) && (wait_q[1] != 0) && (wait_q[2] != 0)))
  else
    $error(
        "%m: row 3 final with rows 0 .. 2 of its vector not waiting (%0d %0d %0d)",
        wait_q[0],
        wait_q[1],
        wait_q[2]
    );

  a_zrow_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wait_q[0] <= Depth0) && (wait_q[1] <= Depth1) && (wait_q[2] <= Depth2))
  else $error("%m: z row stores over their depth (%0d %0d %0d)", wait_q[0], wait_q[1], wait_q[2]);

  a_done_has_vector :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> (inside_q != 0))
  else $error("%m: vector completed with none inside");

  a_done_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_i && (issued_q.size() != 0)) |-> ((cyc_q - issued_q[0]) == REP_LATENCY))
  else
    $error(
        "%m: vector completed %0d cycles after its issue, not REP_LATENCY (%0d)",
        cyc_q - issued_q[0],
        REP_LATENCY
    );

  a_inside_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_q <= InMax)
  else $error("%m: %0d vectors in the pipeline, more than its latency holds", inside_q);

endmodule
