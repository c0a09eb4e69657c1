// vtm_dp_nbo: note-bit-occurrences block of one DP level (the thesis, section 4.4.3, Fig. 4.10).
// Function: for each vector, the flags "some path has bit q equal to v" over the bits of levels
//   1 .. l, set by every K-Best path of the level (kb, one per cycle) and by every chosen DP of
//   the earlier levels completed to this level (lst, up to two per cycle). The two sides fill
//   separate accumulators (the first item of a vector loads, the others OR in). The K-Best side
//   ends a vector with its last path (which carries |DP_l|) and queues its flags, so the level
//   stage never waits for the list; the list side ends with its last pair and merges its flags
//   with the queued ones into one token per vector.
// Latency: the token enters the output FIFO in the cycle of the list's last pair (or of the
//   K-Best side's queued flags, if later).
// Throughput: one K-Best path and one list pair per cycle.
// Handshakes: valid/ready on all ports. kb_info and lst_info give the sizes of the vector of
//   each side, in vector order (popped with its last item); tok comes from a FIFO.
module vtm_dp_nbo
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
#(
    parameter int unsigned KBQ_DEPTH = 2,  // K-Best sides that can wait for their list
    parameter int unsigned ROW = 0  // complex row of the level: no path decides a layer below
) (
    input logic clk_i,
    input logic rst_ni,
    // Constellation of the K-Best side's vector
    input logic kb_info_valid_i,
    output logic kb_info_ready_o,
    input vtm_mod_e kb_info_modu_i,
    // Number and constellation of the list side's vector
    input logic lst_info_valid_i,
    output logic lst_info_ready_o,
    input logic [VID_W-1:0] lst_info_vid_i,
    input vtm_mod_e lst_info_modu_i,
    // K-Best paths of the level
    input logic kb_valid_i,
    output logic kb_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input vtm_lane_kb_t kb_i,  // vid, level and rank are for the bound checker
    // verilator lint_on UNUSEDSIGNAL
    // Chosen DPs of the earlier levels, completed to this level
    input logic lst_valid_i,
    output logic lst_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input vtm_dp_pair_t lst_i,  // vid is for the bound checker
    // verilator lint_on UNUSEDSIGNAL
    // Bit-occurrence tokens, one per vector
    output logic tok_valid_o,
    input logic tok_ready_i,
    output vtm_dp_tok_t tok_o
);

  // Flags at and above OCC_LO can be set; the queues hold only those.
  localparam int unsigned OCC_LO = ROW * LAYER_OCC;

  if (ROW >= NT_MAX) begin : gen_row_check
    $error("vtm_dp_nbo: ROW must be below NT_MAX");
  end

  typedef struct packed {
    logic [RANK_W-1:0]     dp_cnt;
    logic [OCC_W-1:OCC_LO] occ;
  } kbtok_t;

  typedef struct packed {
    logic [VID_W-1:0]      vid;
    logic [1:0]            mlog;
    logic [RANK_W-1:0]     dp_cnt;
    logic [OCC_W-1:OCC_LO] occ;
  } tokq_t;

  logic kb_first_q;  // the next K-Best path is the first of its vector
  logic lst_first_q;
  logic lst_done_q;  // the list side holds its vector's flags and waits
  vtm_occ_t kb_acc_q;
  vtm_occ_t lst_acc_q;
  vtm_occ_t kb_acc;
  vtm_occ_t lst_acc;
  logic kb_fire;
  logic kb_end;
  logic lst_fire;
  logic lst_fin;
  logic kbq_in_ready;
  logic kbq_valid;
  kbtok_t kbq;
  kbtok_t kbq_d;
  logic push;
  logic tok_in_ready;
  tokq_t tok_d;
  tokq_t tok_q;
  logic [$clog2(KBQ_DEPTH+1)-1:0] kbq_count;
  logic [1:0] tok_count;
  // Values no logic reads (the FIFO fill levels, for the bound checker); slang exempts the name _
  // from its unused checks.
  // verilator lint_off UNUSEDSIGNAL
  logic _;
  // verilator lint_on UNUSEDSIGNAL

  assign _               = ^{kbq_count, tok_count};

  // ---------------------------------------------------------------------------------------------
  // K-Best side.
  // ---------------------------------------------------------------------------------------------
  assign kb_ready_o      = kb_info_valid_i & kbq_in_ready;
  assign kb_fire         = kb_valid_i & kb_ready_o;
  assign kb_end          = kb_fire & kb_i.last;
  assign kb_info_ready_o = kb_end;

  always_comb begin
    vtm_occ_t kb_occ;
    kb_occ = occ_live(path_occ(kb_i.path.sym, kb_info_modu_i), ROW);
    kb_acc = kb_first_q ? kb_occ : (kb_acc_q | kb_occ);
  end

  assign kbq_d.dp_cnt = kb_i.dp_cnt;
  assign kbq_d.occ    = kb_acc[OCC_W-1:OCC_LO];

  vtm_fifo #(
      .WIDTH($bits(kbtok_t)),
      .DEPTH(KBQ_DEPTH)
  ) u_kbq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (kb_end),
      .in_ready_o (kbq_in_ready),
      .in_data_i  (kbq_d),
      .out_valid_o(kbq_valid),
      .out_ready_i(push),
      .out_data_o (kbq),
      .count_o    (kbq_count)
  );

  // ---------------------------------------------------------------------------------------------
  // List side and the token.
  // ---------------------------------------------------------------------------------------------
  assign lst_ready_o      = lst_info_valid_i & ~lst_done_q;
  assign lst_fire         = lst_valid_i & lst_ready_o;
  assign lst_fin          = lst_done_q | (lst_fire & lst_i.last);
  assign push             = lst_fin & kbq_valid & tok_in_ready;
  assign lst_info_ready_o = push;

  always_comb begin
    vtm_occ_t lst_occ;
    lst_occ = '0;
    for (int unsigned e = 0; e < 2; e++) begin
      if (lst_i.valid[e]) begin
        lst_occ = lst_occ | occ_live(path_occ(lst_i.path[e].sym, lst_info_modu_i), ROW);
      end
    end
    if (lst_fire) begin
      lst_acc = lst_first_q ? lst_occ : (lst_acc_q | lst_occ);
    end else begin
      lst_acc = lst_acc_q;
    end
  end

  assign tok_d.vid    = lst_info_vid_i;
  assign tok_d.mlog   = lst_info_modu_i;
  assign tok_d.dp_cnt = kbq.dp_cnt;
  assign tok_d.occ    = kbq.occ | lst_acc[OCC_W-1:OCC_LO];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kb_first_q  <= 1'b1;
      lst_first_q <= 1'b1;
      lst_done_q  <= 1'b0;
    end else begin
      if (kb_fire) begin
        kb_first_q <= kb_i.last;
      end
      if (push) begin
        lst_first_q <= 1'b1;
        lst_done_q  <= 1'b0;
      end else if (lst_fire) begin
        lst_first_q <= 1'b0;
        lst_done_q  <= lst_i.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (kb_fire) begin
      kb_acc_q <= kb_acc;
    end
    if (lst_fire) begin
      lst_acc_q <= lst_acc;
    end
  end

  vtm_fifo #(
      .WIDTH($bits(tokq_t)),
      .DEPTH(2)
  ) u_tok_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (tok_in_ready),
      .in_data_i  (tok_d),
      .out_valid_o(tok_valid_o),
      .out_ready_i(tok_ready_i),
      .out_data_o (tok_q),
      .count_o    (tok_count)
  );

  always_comb begin
    tok_o                     = '0;
    tok_o.vid                 = tok_q.vid;
    tok_o.mlog                = tok_q.mlog;
    tok_o.dp_cnt              = tok_q.dp_cnt;
    tok_o.occ[OCC_W-1:OCC_LO] = tok_q.occ;
  end

endmodule
