// vtm_rz_dist_rec_chk: concurrent assertions on the record entries of vtm_top, bound into vtm_top
//   (the bind is at the end of this file): the distributor's R RAM and the job manager's entries.
// Function: (1) the distributor writes a group's R at its record entry when the group's TILE_H
//   vector 0 arrives; the entry's previous group must have no vector left in the distributor
//   then (queued from either source and not yet sent), since every vector reads its R when it is
//   sent. The vectors inside are counted per engine, entry and generation from the QR and replay
//   ports to the send. (2) The job manager hands out only free entries: a shadow of each
//   engine's free entries is set by the distributor's report and by a job context freed with its
//   group open, cleared by the allocation; an allocation must name a shadow-free entry, a report
//   and an abort free an allocated one, and an abort frees a group with no vector left in the
//   distributor. All on clk_i (the distributor's and the job manager's clock).
module vtm_rz_dist_rec_chk
  import vtm_pkg::*;
#(
    parameter  int unsigned NUM_QR    = 2,
    parameter  int unsigned REC_DEPTH = 8,
    localparam int unsigned EngIdxW   = (NUM_QR > 1) ? $clog2(NUM_QR) : 1,
    localparam int unsigned RRamAw    = $clog2(REC_DEPTH + 8)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    // Distributor inputs (vtm_top's nets)
    input logic          [   NUM_QR-1:0]              qr_dist_valid,
    input logic          [   NUM_QR-1:0]              qr_dist_ready,
    // verilator lint_off UNUSEDSIGNAL
    input vtm_qr_vec_t   [   NUM_QR-1:0]              qr_dist_data,
    input logic          [   NUM_QR-1:0]              rep_dist_valid,
    input logic          [   NUM_QR-1:0]              rep_dist_ready,
    input vtm_rep_vec_t  [   NUM_QR-1:0]              rep_dist_data,
    // Distributor internals: the send of a vector, its source and header; the R RAM's write
    input logic                                       dist_send,
    input logic          [ QR_IDX_W-1:0]              dist_sel_engine,
    input logic                                       dist_sel_is_y,
    input vtm_tile_hdr_t                              dist_sel_hdr,
    input logic          [   NUM_QR-1:0]              dist_rr_we,
    input logic          [   NUM_QR-1:0][ RRamAw-1:0] dist_rr_waddr,
    // Record-entry allocator of the job manager (ports of vtm_jm_rec_alloc)
    input logic          [   NUM_QR-1:0][  REC_W-1:0] jm_rec_idx,
    input logic                                       jm_disp_open,
    input logic          [  EngIdxW-1:0]              jm_disp_eng,
    input logic          [CTX_LIMIT-1:0]              jm_grp_open,
    input logic          [CTX_LIMIT-1:0][EngIdxW-1:0] jm_grp_eng,
    input logic          [CTX_LIMIT-1:0][  REC_W-1:0] jm_grp_rec,
    input logic          [CTX_LIMIT-1:0]              jm_grp_gen,
    input logic                                       jm_rec_free_valid,
    input vtm_rec_free_t                              jm_rec_free,
    input logic          [CTX_LIMIT-1:0]              jm_ctx_free
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned CntW = 8;  // more than the distributor's queues hold (8 tiles of 4)
  localparam logic [CntW-1:0] CntOne = 1;

  // ---------------------------------------------------------------------------------------------
  // Vectors of each group (engine, entry, generation) inside the distributor.
  // ---------------------------------------------------------------------------------------------
  logic [NUM_QR-1:0][REC_DEPTH-1:0][1:0][CntW-1:0] cnt_q;
  logic [NUM_QR-1:0][REC_DEPTH-1:0][1:0][CntW-1:0] cnt_in;  // with this cycle's arrivals
  logic                                            send_grp;

  // A sent vector belongs to a group with an entry: a TILE_Y vector, or a TILE_H vector of a
  // tile that opens a group.
  assign send_grp = dist_send && (dist_sel_is_y || !dist_sel_hdr.group_last);

  always_comb begin
    cnt_in = cnt_q;
    for (int unsigned e = 0; e < NUM_QR; e++) begin
      for (int unsigned a = 0; a < REC_DEPTH; a++) begin
        for (int unsigned g = 0; g < 2; g++) begin
          if (qr_dist_valid[e] && qr_dist_ready[e] && !qr_dist_data[e].hdr.group_last
              && (32'(qr_dist_data[e].hdr.rec) == a) && (32'(qr_dist_data[e].hdr.rec_gen) == g))
          begin
            cnt_in[e][a][g] = cnt_in[e][a][g] + CntOne;
          end
          if (rep_dist_valid[e] && rep_dist_ready[e] && (32'(rep_dist_data[e].hdr.rec) == a)
              && (32'(rep_dist_data[e].hdr.rec_gen) == g)) begin
            cnt_in[e][a][g] = cnt_in[e][a][g] + CntOne;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_QR; e++) begin
        for (int unsigned a = 0; a < REC_DEPTH; a++) begin
          for (int unsigned g = 0; g < 2; g++) begin
            cnt_q[e][a][g] <= cnt_in[e][a][g] - CntW'(send_grp && (32'(dist_sel_engine) == e)
                && (32'(dist_sel_hdr.rec) == a) && (32'(dist_sel_hdr.rec_gen) == g)
                && (cnt_in[e][a][g] != '0));
          end
        end
      end
    end
  end

  a_send_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_grp |-> (32'(dist_sel_engine) < NUM_QR) && (32'(dist_sel_hdr.rec) < REC_DEPTH)
                   && (cnt_q[dist_sel_engine][dist_sel_hdr.rec][dist_sel_hdr.rec_gen] != '0))
  else
    $error(
        "%m: vector of entry %0d (engine %0d) sent that the distributor never took",
        dist_sel_hdr.rec,
        dist_sel_engine
    );

  // ---------------------------------------------------------------------------------------------
  // (1) The R of an entry is written only when the entry's previous group (the other
  // generation) has no vector left in the distributor, this cycle's arrivals and sends included.
  // ---------------------------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_QR; e++) begin : gen_eng
    logic r_grp_we;
    logic r_prev_left;

    assign r_grp_we = dist_rr_we[e] && (32'(dist_rr_waddr[e]) < REC_DEPTH);
    assign r_prev_left =
        cnt_in[e][32'(dist_rr_waddr[e])%REC_DEPTH][!qr_dist_data[e].hdr.rec_gen] != '0;

    a_r_write_vec0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        r_grp_we |-> qr_dist_valid[e] && qr_dist_ready[e] && (qr_dist_data[e].vec == '0)
                     && !qr_dist_data[e].hdr.group_last
                     && (32'(dist_rr_waddr[e]) == 32'(qr_dist_data[e].hdr.rec)))
    else
      $error(
          "%m: engine %0d R written at entry %0d without its group's vector 0", e, dist_rr_waddr[e]
      );

    a_r_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) r_grp_we |-> !r_prev_left)
    else
      $error(
          "%m: engine %0d R of entry %0d overwritten while %0d vectors of its group remain",
          e,
          dist_rr_waddr[e],
          cnt_in[e][32'(dist_rr_waddr[e])%REC_DEPTH][!qr_dist_data[e].hdr.rec_gen]
      );
  end

  // ---------------------------------------------------------------------------------------------
  // (2) Entries the job manager hands out are free by a report or an abort.
  // ---------------------------------------------------------------------------------------------
  logic [NUM_QR-1:0][REC_DEPTH-1:0] free_q;
  logic [NUM_QR-1:0][REC_DEPTH-1:0] free_d;
  logic                             rep_ok;  // the report names an allocated entry
  logic                             abort_ok;  // an abort frees allocated entries, groups empty
  logic                             alloc_ok;

  always_comb begin
    free_d   = free_q;
    rep_ok   = 1'b1;
    abort_ok = 1'b1;
    alloc_ok = 1'b1;
    if (jm_disp_open) begin
      alloc_ok = (32'(jm_disp_eng) < NUM_QR) && free_q[jm_disp_eng][jm_rec_idx[jm_disp_eng]];
      free_d[jm_disp_eng][jm_rec_idx[jm_disp_eng]] = 1'b0;
    end
    if (jm_rec_free_valid) begin
      rep_ok = !free_q[jm_rec_free.engine][jm_rec_free.rec];
      free_d[jm_rec_free.engine][jm_rec_free.rec] = 1'b1;
    end
    for (int unsigned c = 0; c < CTX_LIMIT; c++) begin
      if (jm_ctx_free[c] && jm_grp_open[c]) begin
        abort_ok = abort_ok && !free_q[jm_grp_eng[c]][jm_grp_rec[c]]
                   && (cnt_q[jm_grp_eng[c]][jm_grp_rec[c]][jm_grp_gen[c]] == '0);
        free_d[jm_grp_eng[c]][jm_grp_rec[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jm_disp_open |-> alloc_ok)
  else
    $error(
        "%m: entry %0d of engine %0d allocated, but neither reported nor aborted since",
        jm_rec_idx[jm_disp_eng],
        jm_disp_eng
    );

  a_report_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jm_rec_free_valid |-> rep_ok)
  else
    $error(
        "%m: report for entry %0d of engine %0d, which is not allocated",
        jm_rec_free.rec,
        jm_rec_free.engine
    );

  a_abort_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (jm_ctx_free != '0) |-> abort_ok)
  else
    $error("%m: a context freed with its group open frees a free entry or one with vectors left");

endmodule

bind vtm_top vtm_rz_dist_rec_chk #(
    .NUM_QR   (NUM_QR),
    .REC_DEPTH(REC_DEPTH)
) u_vtm_rz_dist_rec_chk (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .qr_dist_valid    (qr_dist_valid),
    .qr_dist_ready    (qr_dist_ready),
    .qr_dist_data     (qr_dist_data),
    .rep_dist_valid   (rep_dist_valid),
    .rep_dist_ready   (rep_dist_ready),
    .rep_dist_data    (rep_dist_data),
    .dist_send        (u_rz_dist.send),
    .dist_sel_engine  (u_rz_dist.sel_engine),
    .dist_sel_is_y    (u_rz_dist.sel_is_y),
    .dist_sel_hdr     (u_rz_dist.sel.hdr),
    .dist_rr_we       (u_rz_dist.rr_we),
    .dist_rr_waddr    (u_rz_dist.rr_waddr_eng),
    .jm_rec_idx       (u_job_mgr.u_tile_disp.u_rec_alloc.rec_idx_o),
    .jm_disp_open     (u_job_mgr.u_tile_disp.u_rec_alloc.disp_open_i),
    .jm_disp_eng      (u_job_mgr.u_tile_disp.u_rec_alloc.disp_eng_i),
    .jm_grp_open      (u_job_mgr.u_tile_disp.u_rec_alloc.grp_open_o),
    .jm_grp_eng       (u_job_mgr.u_tile_disp.u_rec_alloc.grp_eng_o),
    .jm_grp_rec       (u_job_mgr.u_tile_disp.u_rec_alloc.grp_rec_o),
    .jm_grp_gen       (u_job_mgr.u_tile_disp.u_rec_alloc.grp_gen_o),
    .jm_rec_free_valid(u_job_mgr.u_tile_disp.u_rec_alloc.dist_jm_rec_free_valid_i),
    .jm_rec_free      (u_job_mgr.u_tile_disp.u_rec_alloc.dist_jm_rec_free_i),
    .jm_ctx_free      (u_job_mgr.u_tile_disp.u_rec_alloc.ctx_free_i)
);
