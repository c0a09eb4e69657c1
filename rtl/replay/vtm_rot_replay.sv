// vtm_rot_replay: rotation replay of one QR engine: applies the rotations of a group's H,
//   recorded by the engine as a direction record, to the group's further y vectors (TILE_Y
//   tiles), bit-exact with the engine's own y path (specification "QR decomposition by CORDIC",
//   section "Direction record", paragraph "Replay").
// Function: a direction store of REC_DEPTH entries (a vtm_ram_1r1w slice per pass and one for
//   nt, written at entry hdr.rec when a record arrives; per entry a generation flop and a
//   written flag); an input register where a y vector waits until its entry holds a record of
//   its generation (hdr.rec_gen) and the output buffer has a slot for it; a fixed pipeline that
//   sends the vector's rows one per cycle through every pass of the table in order (Im pass j:
//   2D rotations; Re pass j: 4D, Householder 3D or 2D rotation of the real and the imaginary
//   parts), each with the record's bits, passing its words through unchanged where the
//   record's size has no such pass; the z stage; the output buffer, in arrival order.
// Latency: rep_latency() + 2 cycles from issue to rep_dist_valid_o, every size (126 for
//   NR_MAX = NT_MAX = 4); issue is the cycle after the input transfer when the record is there.
// Throughput: one vector every REP_BEATS (4) cycles, every size, while rep_dist_ready_i is high.
// Handshakes: valid/ready on all three ports. qr_rep_ready_o is constant 1: each record has an
//   entry of its own (the job manager allocates entries), so the store never refuses one.
//   tb_rep_ready_o comes from flops only; rep_dist_data_o holds while valid and not ready.
module vtm_rot_replay
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
  import vtm_rep_pkg::*;
#(
    parameter int unsigned REC_DEPTH = 8  // record entries, 2 .. REC_DEPTH_MAX, power of two
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // QR engine -> replay: direction records, one per TILE_H tile with group_last = 0
    input  logic          qr_rep_valid_i,
    output logic          qr_rep_ready_o,
    input  vtm_dirrec_t   qr_rep_rec_i,
    input  vtm_tile_hdr_t qr_rep_hdr_i,
    // Tile buffer -> replay: y vectors of TILE_Y tiles, one per transfer
    input  logic          tb_rep_valid_i,
    output logic          tb_rep_ready_o,
    input  vtm_rep_in_t   tb_rep_data_i,
    // Replay -> distributor: z vectors, in the order the y vectors arrived
    output logic          rep_dist_valid_o,
    input  logic          rep_dist_ready_i,
    output vtm_rep_vec_t  rep_dist_data_o
);

  localparam int unsigned RecAW = $clog2(REC_DEPTH);
  localparam int unsigned Latency = rep_latency();
  // A slot is taken at issue and free again 3 cycles after the vector's z is written (counted,
  // read, taken); one slot per REP_BEATS cycles of that time keeps the input at full rate.
  localparam int unsigned ObufDepth = (Latency + 3 + REP_BEATS - 1) / REP_BEATS;

  if ((REC_DEPTH < 2) || (REC_DEPTH > REC_DEPTH_MAX) || ((REC_DEPTH & (REC_DEPTH - 1)) != 0))
  begin : gen_rec_depth_check
    $error("vtm_rot_replay: REC_DEPTH must be a power of two from 2 to REC_DEPTH_MAX");
  end
  if ((NR_MAX > 4) || (NT_MAX > NR_MAX)) begin : gen_size_check
    $error("vtm_rot_replay: NT_MAX <= NR_MAX <= 4 (larger Re passes need split vectorings)");
  end

  // -----------------------------------------------------------------------------------------
  // Direction store bookkeeping: generation and written flag per entry, set with the record.
  // -----------------------------------------------------------------------------------------
  logic [REC_DEPTH-1:0] gen_q;
  logic [REC_DEPTH-1:0] written_q;
  logic                 rec_we;
  logic [    RecAW-1:0] rec_waddr;

  assign qr_rep_ready_o = 1'b1;
  assign rec_we         = qr_rep_valid_i;
  assign rec_waddr      = qr_rep_hdr_i.rec[RecAW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q     <= '0;
      written_q <= '0;
    end else if (rec_we) begin
      gen_q[rec_waddr]     <= qr_rep_hdr_i.rec_gen;
      written_q[rec_waddr] <= 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Input register and issue. A record written in cycle c is in every store slice from c + 1,
  // the first cycle its entry's flags match, so the first read of it sees it.
  // -----------------------------------------------------------------------------------------
  logic                    in_valid_q;
  vtm_rep_in_t             in_q;
  logic        [RecAW-1:0] in_entry;
  logic                    in_match;
  logic                    ser_ready;
  logic                    alloc_ok;
  logic                    issue;

  assign in_entry       = in_q.hdr.rec[RecAW-1:0];
  assign in_match       = written_q[in_entry] && (gen_q[in_entry] == in_q.hdr.rec_gen);
  assign issue          = in_valid_q && in_match && ser_ready && alloc_ok;
  assign tb_rep_ready_o = !in_valid_q || issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (tb_rep_ready_o) begin
      in_valid_q <= tb_rep_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tb_rep_valid_i && tb_rep_ready_o) begin
      in_q <= tb_rep_data_i;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Pipeline: serializer, then for every column j the Im pass and (where NR_MAX-1-j >= 1) the
  // Re pass, in the order of the pass table. st_*[j] is the row beat stream into Im pass j,
  // st_*[NT_MAX] the stream into the z stage.
  // -----------------------------------------------------------------------------------------
  logic         [  NT_MAX:0]            st_valid;
  vtm_rep_tag_t [  NT_MAX:0]            st_tag;
  vtm_qr_cw_t   [  NT_MAX:0]            st_row;
  logic         [  NT_MAX:0]            st_pre;
  logic         [  NT_MAX:0][REC_W-1:0] st_pre_rec;
  logic         [NT_MAX-1:0]            im_valid;
  vtm_rep_tag_t [NT_MAX-1:0]            im_tag;
  vtm_qr_cw_t   [NT_MAX-1:0]            im_row;

  assign st_pre[0]     = issue;
  assign st_pre_rec[0] = in_q.hdr.rec;

  vtm_rep_ser u_ser (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ready_o    (ser_ready),
      .issue_i    (issue),
      .issue_rec_i(in_q.hdr.rec),
      .issue_y_i  (in_q.y),
      .out_valid_o(st_valid[0]),
      .out_tag_o  (st_tag[0]),
      .out_row_o  (st_row[0])
  );

  for (genvar j = 0; j < NT_MAX; j++) begin : gen_col
    vtm_rep_im_pass #(
        .J        (j),
        .REC_DEPTH(REC_DEPTH)
    ) u_im (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .rec_we_i   (rec_we),
        .rec_waddr_i(rec_waddr),
        .rec_i      (qr_rep_rec_i),
        .pre_i      (st_pre[j]),
        .pre_rec_i  (st_pre_rec[j]),
        .in_valid_i (st_valid[j]),
        .in_tag_i   (st_tag[j]),
        .in_row_i   (st_row[j]),
        .out_valid_o(im_valid[j]),
        .out_tag_o  (im_tag[j]),
        .out_row_o  (im_row[j])
    );

    if (NR_MAX - 1 - j >= 1) begin : gen_re
      vtm_rep_re_pass #(
          .J        (j),
          .REC_DEPTH(REC_DEPTH)
      ) u_re (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .rec_we_i   (rec_we),
          .rec_waddr_i(rec_waddr),
          .rec_i      (qr_rep_rec_i),
          .in_valid_i (im_valid[j]),
          .in_tag_i   (im_tag[j]),
          .in_row_i   (im_row[j]),
          .pre_o      (st_pre[j+1]),
          .pre_rec_o  (st_pre_rec[j+1]),
          .out_valid_o(st_valid[j+1]),
          .out_tag_o  (st_tag[j+1]),
          .out_row_o  (st_row[j+1])
      );
    end else begin : gen_no_re
      assign st_valid[j+1]   = im_valid[j];
      assign st_tag[j+1]     = im_tag[j];
      assign st_row[j+1]     = im_row[j];
      assign st_pre[j+1]     = 1'b0;
      assign st_pre_rec[j+1] = '0;
    end
  end

  // z stage and output buffer.
  logic           done;
  vtm_zvec_t      done_z;
  vtm_rep_vmeta_t in_meta;

  vtm_rep_zout #(
      .REC_DEPTH(REC_DEPTH)
  ) u_zout (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_we_i   (rec_we),
      .rec_waddr_i(rec_waddr),
      .rec_i      (qr_rep_rec_i),
      .in_valid_i (st_valid[NT_MAX]),
      .in_tag_i   (st_tag[NT_MAX]),
      .in_row_i   (st_row[NT_MAX]),
      .done_o     (done),
      .done_z_o   (done_z)
  );

  assign in_meta.hdr  = in_q.hdr;
  assign in_meta.vec  = in_q.vec;
  assign in_meta.last = in_q.last;
  assign in_meta.err  = in_q.err;

  vtm_rep_obuf #(
      .DEPTH(ObufDepth)
  ) u_obuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_ok_o      (alloc_ok),
      .alloc_i         (issue),
      .alloc_meta_i    (in_meta),
      .done_i          (done),
      .done_z_i        (done_z),
      .rep_dist_valid_o(rep_dist_valid_o),
      .rep_dist_ready_i(rep_dist_ready_i),
      .rep_dist_data_o (rep_dist_data_o)
  );

  // The record's header supplies only the entry and its generation; the read notice after the
  // last pass has no store behind it; the entry index is narrower than the header's field when
  // REC_DEPTH < REC_DEPTH_MAX.
  logic unused_replay;
  assign unused_replay = ^{qr_rep_hdr_i, st_pre[NT_MAX], st_pre_rec[NT_MAX]};

endmodule
