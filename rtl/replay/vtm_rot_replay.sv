// vtm_rot_replay: rotation replay of one QR engine: applies the rotations of a group's H,
//   recorded by the engine as a direction record, to the group's further y vectors (TILE_Y
//   tiles), bit-exact with the engine's own y path (specification "QR decomposition by CORDIC",
//   section "Direction record", paragraph "Replay").
// Function: a direction store of REC_DEPTH entries (a vtm_ram_1r1w slice per pass and one for
//   nt, written at entry hdr.rec when a record arrives; per entry a generation flop and a
//   written flag); an input register where a y vector waits until its entry holds a record of
//   its generation (hdr.rec_gen), the output buffer has a slot for it and the 4-cycle grid of
//   the vectors inside allows it; a fixed pipeline that sends the vector's rows one per cycle
//   through every pass of the table in order, four processors for the seven passes (IM 0; RE 0
//   and RE 1; IM 1 and IM 3; IM 2 and RE 2, each pair on disjoint cycles of the grid), each
//   pass with the record's bits, passing its words unchanged where the record's size has no
//   such pass; each row leaves for the z stage when its last pass ends; the output buffer, in
//   arrival order.
// Latency: REP_LATENCY + 2 cycles from issue to rep_dist_valid_o, every size (115 for
//   NR_MAX = NT_MAX = 4); issue is the cycle after the input transfer when the record is there,
//   up to 3 cycles later while another vector is inside (its grid).
// Throughput: one vector every REP_BEATS (4) cycles, every size, while rep_dist_ready_i is high.
// Handshakes: valid/ready on all three ports; qr_rep_ready_o is constant 1, tb_rep_ready_o comes
//   from flops only, rep_dist_data_o holds while valid and not ready.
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
  // A slot is taken at issue and free again 3 cycles after the vector's z is written (counted,
  // read, taken); one slot per REP_BEATS cycles of that time keeps the input at full rate (29).
  // The buffer has the 64 words of the register-file macro the RAM wrapper maps its arrays to:
  // 29 to 32 slots would be arrays of at most 4,096 bits, which the wrapper keeps in flops.
  localparam int unsigned ObufMin = (REP_LATENCY + 3 + REP_BEATS - 1) / REP_BEATS;
  localparam int unsigned ObufDepth = (ObufMin > 64) ? ObufMin : 64;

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
  // the first cycle its entry's flags match, so the first read of it sees it. Vectors inside
  // the pipeline share processors on fixed cycles of a 4-cycle grid: a vector issues a multiple
  // of 4 cycles after the previous one, or on a grid of its own when the previous one issued
  // more than REP_T_SPAN cycles ago (it has left every processor).
  // -----------------------------------------------------------------------------------------
  localparam int unsigned SinceW = $clog2(REP_T_SPAN + 2);
  localparam logic [SinceW-1:0] SinceMax = '1;
  localparam logic [SinceW-1:0] SinceOne = SinceW'(1);

  logic                     in_valid_q;
  vtm_rep_in_t              in_q;
  logic        [ RecAW-1:0] in_entry;
  logic                     in_match;
  logic                     ser_ready;
  logic                     alloc_ok;
  logic        [SinceW-1:0] since_q;
  logic                     grid_ok;
  logic                     issue;

  assign in_entry       = in_q.hdr.rec[RecAW-1:0];
  assign in_match       = written_q[in_entry] && (gen_q[in_entry] == in_q.hdr.rec_gen);
  assign grid_ok        = (since_q[1:0] == 2'b00) || (since_q == SinceMax);
  assign issue          = in_valid_q && in_match && ser_ready && alloc_ok && grid_ok;
  assign tb_rep_ready_o = !in_valid_q || issue;

  // Cycles since the last issue, saturating.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= SinceMax;
    end else if (issue) begin
      since_q <= SinceOne;
    end else if (since_q != SinceMax) begin
      since_q <= since_q + SinceOne;
    end
  end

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
  // Pipeline (vtm_rep_pipe: the passes and the z stage) and output buffer.
  // -----------------------------------------------------------------------------------------
  logic           done;
  vtm_zvec_t      done_z;
  vtm_rep_vmeta_t in_meta;

  vtm_rep_pipe #(
      .REC_DEPTH(REC_DEPTH)
  ) u_pipe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_we_i   (rec_we),
      .rec_waddr_i(rec_waddr),
      .rec_i      (qr_rep_rec_i),
      .ready_o    (ser_ready),
      .issue_i    (issue),
      .issue_rec_i(in_q.hdr.rec),
      .issue_y_i  (in_q.y),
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

  // The record's header supplies only the entry and its generation; the entry index is
  // narrower than the header's field when REC_DEPTH < REC_DEPTH_MAX.
  logic unused_replay;
  assign unused_replay = ^qr_rep_hdr_i;

endmodule
