// vtm_rot_replay_chk: concurrent assertions on vtm_rot_replay, bound into every instance.
// Function: handshake rules on the record input, the y input and the z output (vtm_hs_chk);
//   legal inputs (record entry below REC_DEPTH, record sizes 1 <= nt <= nr <= NR_MAX); ready,
//   valid and the output fields known out of reset (z only for a vector without err: its z is
//   then don't-care); the record input never refused; a vector enters the pipeline only when a
//   shadow of the direction store (generation and written flag per entry, kept from the record
//   port) holds a record of the vector's generation at its entry, and at most one vector every
//   REP_BEATS cycles; every output vector is the oldest accepted input vector not yet sent
//   (header, vector index, last, err), so vectors leave in arrival order, none is dropped,
//   duplicated or invented; at most OBUF_DEPTH + 1 vectors are inside (input register and the
//   output buffer's slots); no record is written to an entry while vectors of the group it holds
//   (entry and generation) are inside, from their input transfer to their output transfer.
module vtm_rot_replay_chk
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter int unsigned REC_DEPTH  = 8,
    parameter int unsigned OBUF_DEPTH = 32
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      qr_rep_valid_i,
    input logic                      qr_rep_ready_o,
    input vtm_dirrec_t               qr_rep_rec_i,
    input vtm_tile_hdr_t             qr_rep_hdr_i,
    input logic                      tb_rep_valid_i,
    input logic                      tb_rep_ready_o,
    input vtm_rep_in_t               tb_rep_data_i,
    input logic                      rep_dist_valid_o,
    input logic                      rep_dist_ready_i,
    input vtm_rep_vec_t              rep_dist_data_o,
    // Internal: a vector enters the pipeline, with its record entry and generation
    input logic                      issue_i,
    input logic          [REC_W-1:0] issue_rec_i,
    input logic                      issue_gen_i
);

  localparam int unsigned PendDepth = OBUF_DEPTH + 2;
  localparam int unsigned PendW = $clog2(PendDepth);
  localparam int unsigned PendCntW = $clog2(PendDepth + 1);
  localparam int unsigned SinceW = $clog2(REP_BEATS + 1);
  localparam logic [PendW-1:0] PendLast = PendW'(PendDepth - 1);
  localparam logic [SinceW-1:0] SinceMax = SinceW'(REP_BEATS);

  logic rec_fire;
  logic in_fire;
  logic out_fire;

  assign rec_fire = qr_rep_valid_i && qr_rep_ready_o;
  assign in_fire  = tb_rep_valid_i && tb_rep_ready_o;
  assign out_fire = rep_dist_valid_o && rep_dist_ready_i;

  vtm_hs_chk #(
      .WIDTH($bits(vtm_dirrec_t) + $bits(vtm_tile_hdr_t))
  ) u_rec_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(qr_rep_valid_i),
      .ready_i(qr_rep_ready_o),
      .data_i ({qr_rep_rec_i, qr_rep_hdr_i})
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_rep_in_t))
  ) u_in_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tb_rep_valid_i),
      .ready_i(tb_rep_ready_o),
      .data_i (tb_rep_data_i)
  );

  vtm_hs_chk #(
      .WIDTH($bits(vtm_rep_vec_t))
  ) u_out_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rep_dist_valid_o),
      .ready_i(rep_dist_ready_i),
      .data_i (rep_dist_data_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Inputs and known values.
  // ---------------------------------------------------------------------------------------------
  a_rec_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qr_rep_valid_i |-> (32'(qr_rep_hdr_i.rec) < REC_DEPTH))
  else $error("%m: record for entry %0d, REC_DEPTH %0d", qr_rep_hdr_i.rec, REC_DEPTH);

  a_rec_sizes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qr_rep_valid_i |-> ((qr_rep_rec_i.nt >= 1) && (qr_rep_rec_i.nt <= qr_rep_rec_i.nr)
                          && (32'(qr_rep_rec_i.nr) <= NR_MAX)))
  else $error("%m: record with illegal sizes nr %0d nt %0d", qr_rep_rec_i.nr, qr_rep_rec_i.nt);

  a_in_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tb_rep_valid_i |-> (32'(tb_rep_data_i.hdr.rec) < REC_DEPTH))
  else $error("%m: y vector for entry %0d, REC_DEPTH %0d", tb_rep_data_i.hdr.rec, REC_DEPTH);

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {qr_rep_ready_o, tb_rep_ready_o}
  ))
  else $error("%m: ready is X out of reset");

  a_out_meta_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rep_dist_valid_o |-> !$isunknown(
      {rep_dist_data_o.hdr, rep_dist_data_o.vec, rep_dist_data_o.last, rep_dist_data_o.err}
  ))
  else $error("%m: output header, vec, last or err is X");

  a_out_z_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rep_dist_valid_o && !rep_dist_data_o.err) |-> !$isunknown(
      rep_dist_data_o.z
  ))
  else $error("%m: output z is X");

  // Each record has an entry of its own: the store takes every record at once.
  a_rec_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qr_rep_ready_o)
  else $error("%m: record input refused");

  // ---------------------------------------------------------------------------------------------
  // Record gate and issue spacing.
  // ---------------------------------------------------------------------------------------------
  logic        [REC_DEPTH-1:0] sh_gen_q;
  logic        [REC_DEPTH-1:0] sh_written_q;
  logic        [   SinceW-1:0] since_q;
  int unsigned                 issue_entry;

  assign issue_entry = 32'(issue_rec_i) % REC_DEPTH;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_gen_q     <= '0;
      sh_written_q <= '0;
      since_q      <= SinceMax;
    end else begin
      if (rec_fire) begin
        sh_gen_q[32'(qr_rep_hdr_i.rec)%REC_DEPTH]     <= qr_rep_hdr_i.rec_gen;
        sh_written_q[32'(qr_rep_hdr_i.rec)%REC_DEPTH] <= 1'b1;
      end
      if (issue_i) begin
        since_q <= '0;
      end else if (since_q != SinceMax) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  a_issue_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i |-> (sh_written_q[issue_entry] && (sh_gen_q[issue_entry] == issue_gen_i)))
  else
    $error(
        "%m: vector of entry %0d generation %0d entered before its record", issue_entry, issue_gen_i
    );

  a_issue_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i |-> (32'(since_q) >= REP_BEATS - 1))
  else $error("%m: vectors entered less than REP_BEATS cycles apart");

  // ---------------------------------------------------------------------------------------------
  // Order: a FIFO of the accepted inputs' header, vec, last and err; every output is its head.
  // ---------------------------------------------------------------------------------------------
  vtm_rep_vmeta_t                pend_q     [PendDepth];
  logic           [   PendW-1:0] pend_wr_q;
  logic           [   PendW-1:0] pend_rd_q;
  logic           [PendCntW-1:0] pend_cnt_q;
  vtm_rep_vmeta_t                in_meta;
  vtm_rep_vmeta_t                out_meta;
  vtm_rep_vmeta_t                head_meta;

  assign in_meta.hdr   = tb_rep_data_i.hdr;
  assign in_meta.vec   = tb_rep_data_i.vec;
  assign in_meta.last  = tb_rep_data_i.last;
  assign in_meta.err   = tb_rep_data_i.err;
  assign out_meta.hdr  = rep_dist_data_o.hdr;
  assign out_meta.vec  = rep_dist_data_o.vec;
  assign out_meta.last = rep_dist_data_o.last;
  assign out_meta.err  = rep_dist_data_o.err;
  assign head_meta     = pend_q[pend_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_wr_q  <= '0;
      pend_rd_q  <= '0;
      pend_cnt_q <= '0;
    end else begin
      if (in_fire && (32'(pend_cnt_q) < PendDepth)) begin
        pend_wr_q <= (pend_wr_q == PendLast) ? '0 : pend_wr_q + 1'b1;
      end
      if (out_fire && (pend_cnt_q != '0)) begin
        pend_rd_q <= (pend_rd_q == PendLast) ? '0 : pend_rd_q + 1'b1;
      end
      pend_cnt_q <= pend_cnt_q + PendCntW'(in_fire && (32'(pend_cnt_q) < PendDepth))
          - PendCntW'(out_fire && (pend_cnt_q != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && (32'(pend_cnt_q) < PendDepth)) begin
      pend_q[pend_wr_q] <= in_meta;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Record entries held: every pass reads a vector's record entry (the Re-pass processor in every
  // stage), so an entry must not be written while vectors of its group are inside, from the
  // input transfer to the output transfer. A group is an entry and a generation; the vectors
  // inside are counted per entry and generation, and a record for an entry is refused while the
  // group of the record the entry holds (the shadow's generation) has vectors inside. A vector
  // of the entry's next group (the other generation) may wait at the input for its record. The
  // last vector's output in the cycle of the write is no longer inside.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned GrpCntW = $clog2(OBUF_DEPTH + 3);

  logic        [REC_DEPTH-1:0][1:0][GrpCntW-1:0] grp_cnt_q;
  int unsigned                                   in_grp_entry;
  int unsigned                                   out_grp_entry;
  int unsigned                                   rec_grp_entry;
  logic                                          rec_held;

  assign in_grp_entry  = 32'(tb_rep_data_i.hdr.rec) % REC_DEPTH;
  assign out_grp_entry = 32'(rep_dist_data_o.hdr.rec) % REC_DEPTH;
  assign rec_grp_entry = 32'(qr_rep_hdr_i.rec) % REC_DEPTH;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_cnt_q <= '0;
    end else begin
      for (int unsigned a = 0; a < REC_DEPTH; a++) begin
        for (int unsigned g = 0; g < 2; g++) begin
          grp_cnt_q[a][g] <= grp_cnt_q[a][g]
              + GrpCntW'(in_fire && (in_grp_entry == a) && (32'(tb_rep_data_i.hdr.rec_gen) == g))
              - GrpCntW'(out_fire && (out_grp_entry == a)
                         && (32'(rep_dist_data_o.hdr.rec_gen) == g) && (grp_cnt_q[a][g] != '0));
        end
      end
    end
  end

  always_comb begin
    logic [GrpCntW-1:0] held;
    held = grp_cnt_q[rec_grp_entry][sh_gen_q[rec_grp_entry]];
    if (out_fire && (out_grp_entry == rec_grp_entry)
        && (rep_dist_data_o.hdr.rec_gen == sh_gen_q[rec_grp_entry]) && (held != '0)) begin
      held = held - GrpCntW'(1);
    end
    rec_held = sh_written_q[rec_grp_entry] && (held != '0);
  end

  a_rec_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_fire |-> !rec_held)
  else
    $error(
        "%m: record for entry %0d written while vectors of its group (generation %0d) are inside",
        rec_grp_entry,
        sh_gen_q[rec_grp_entry]
    );

  a_inside_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pend_cnt_q) <= OBUF_DEPTH + 1)
  else
    $error(
        "%m: %0d vectors inside, more than the output buffer and input register hold", pend_cnt_q
    );

  a_out_has_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire |-> (pend_cnt_q != '0))
  else $error("%m: output vector without an input vector");

  a_out_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_fire && (pend_cnt_q != '0)) |-> (out_meta == head_meta))
  else
    $error(
        "%m: output vector (entry %0d vec %0d) is not the oldest input (entry %0d vec %0d)",
        out_meta.hdr.rec,
        out_meta.vec,
        head_meta.hdr.rec,
        head_meta.vec
    );

endmodule
