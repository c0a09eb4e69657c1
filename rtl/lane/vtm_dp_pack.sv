// vtm_dp_pack: packs a DP list stream into full pairs.
// Function: the input carries zero to three entries per transfer (in_i.valid 2'b00, 2'b01 or
//   2'b11, then the extra entry in_x when in_x_valid_i) with a last flag per vector; the output
//   carries two entries per transfer except the vector's final one (one entry), or a single
//   transfer with valid = 2'b00 for a vector without entries. Entry order is kept. One entry can
//   wait in a hold register; a vector that ends with three entries (held one plus a pair, or a
//   transfer of three) takes one more output cycle. The extra entry is allowed only while no
//   entry is held (the user sends it after full pairs only).
// Latency: one cycle (registered output).
// Throughput: one input transfer and one output transfer per cycle.
// Handshakes: valid/ready; in_ready_o = the output register is free or moves on, and no
//   flush is pending (from flops and out_ready_i).
module vtm_dp_pack
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
#(
    // Complex row of the user's level: no entry decides a layer below ROW (nor, with IS_IM, the
    // real part of layer ROW); those fields are taken as 0, and the registers hold layers ROW ..
    // NT_MAX-1 only.
    parameter int unsigned ROW   = 0,
    parameter bit          IS_IM = 1'b0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // Entries in list order
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  vtm_dp_pair_t in_i,
    input  logic         in_x_valid_i,  // a third entry after in_i's (only while none is held)
    input  vtm_path_t    in_x_i,
    // Packed pairs
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output vtm_dp_pair_t out_o
);

  // Entries as the registers hold them: layers ROW .. NT_MAX-1 only (spath_t, spair_t,
  // path_cut, path_ext).
  `include "vtm_dp_spath.svh"

  logic                     out_valid_q;
  spair_t                   out_q;
  logic                     hold_q;  // one entry waits in hold_path_q
  logic                     flush_q;  // the held entry is its vector's last: emit it alone
  spath_t                   hold_path_q;
  vtm_path_t                hold_path;
  logic         [VID_W-1:0] hold_vid_q;
  logic                     can_emit;
  logic                     fire;
  logic                     emit;
  vtm_dp_pair_t             emit_d;
  logic                     hold_d;
  logic                     flush_d;
  vtm_path_t                hold_path_d;

  if (ROW >= NT_MAX) begin : gen_row_check
    $error("vtm_dp_pack: ROW must be below NT_MAX");
  end

  // The entries with the fields that no entry of the level decides driven 0.
  function automatic vtm_path_t path_live(vtm_path_t p);
    vtm_path_t o;
    o = p;
    for (int unsigned j = 0; j + 1 <= ROW; j++) begin
      o.sym[j] = '0;
    end
    if (IS_IM) begin
      o.sym[ROW].re = '0;
    end
    return o;
  endfunction

  vtm_path_t [1:0] in_p;
  vtm_path_t    in_x_l;

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      in_p[e] = path_live(in_i.path[e]);
    end
    in_x_l = path_live(in_x_i);
  end

  assign can_emit   = ~out_valid_q | out_ready_i;
  assign in_ready_o = can_emit & ~flush_q;
  assign fire       = in_valid_i & in_ready_o;

  // Entries of this cycle in order: the held one first, then the input's.
  always_comb begin
    vtm_path_t [2:0] ent;
    logic      [1:0] n_in;
    logic      [1:0] tot;
    n_in = 2'(in_i.valid[0]) + 2'(in_i.valid[1]) + 2'(in_x_valid_i);
    if (hold_q) begin
      ent[0] = hold_path;
      ent[1] = in_p[0];
      ent[2] = in_p[1];
    end else if (in_i.valid[0]) begin
      ent[0] = in_p[0];
      ent[1] = in_i.valid[1] ? in_p[1] : in_x_l;
      ent[2] = in_x_l;
    end else begin
      ent[0] = in_x_l;
      ent[1] = in_x_l;
      ent[2] = in_x_l;
    end
    tot         = n_in + 2'(hold_q);
    emit        = 1'b0;
    emit_d      = '0;
    emit_d.vid  = in_i.vid;
    hold_d      = hold_q;
    flush_d     = 1'b0;
    hold_path_d = hold_path;
    if (flush_q) begin
      emit           = can_emit;
      emit_d.valid   = 2'b01;
      emit_d.last    = 1'b1;
      emit_d.path[0] = hold_path;
      emit_d.vid     = hold_vid_q;
      hold_d         = ~can_emit;
      flush_d        = ~can_emit;
    end else if (fire) begin
      emit_d.path[0] = ent[0];
      emit_d.path[1] = ent[1];
      if (in_i.last) begin
        emit        = 1'b1;
        emit_d.last = (tot != 2'd3);
        case (tot)
          2'd0:    emit_d.valid = 2'b00;
          2'd1:    emit_d.valid = 2'b01;
          default: emit_d.valid = 2'b11;
        endcase
        hold_d      = (tot == 2'd3);
        flush_d     = (tot == 2'd3);
        hold_path_d = ent[2];
      end else if (tot >= 2'd2) begin
        emit         = 1'b1;
        emit_d.valid = 2'b11;
        hold_d       = (tot == 2'd3);
        hold_path_d  = ent[2];
      end else if (tot == 2'd1) begin
        hold_d      = 1'b1;
        hold_path_d = ent[0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      hold_q      <= 1'b0;
      flush_q     <= 1'b0;
    end else begin
      if (can_emit) begin
        out_valid_q <= emit;
      end
      hold_q  <= hold_d;
      flush_q <= flush_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_q.vid   <= emit_d.vid;
      out_q.valid <= emit_d.valid;
      out_q.last  <= emit_d.last;
      for (int unsigned e = 0; e < 2; e++) begin
        out_q.path[e] <= path_cut(emit_d.path[e]);
      end
    end
    if (fire) begin
      hold_path_q <= path_cut(hold_path_d);
      hold_vid_q  <= in_i.vid;
    end
  end

  assign hold_path   = path_ext(hold_path_q);

  assign out_valid_o = out_valid_q;
  always_comb begin
    out_o.vid   = out_q.vid;
    out_o.valid = out_q.valid;
    out_o.last  = out_q.last;
    for (int unsigned e = 0; e < 2; e++) begin
      out_o.path[e] = path_ext(out_q.path[e]);
    end
  end

endmodule
