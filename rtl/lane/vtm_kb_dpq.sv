// vtm_kb_dpq: store of one level's discarded paths (DP_l) on their way to the DP unit.
// Function: in the cycle of a vector's last announcement the NC loop hands over DP_l (at most
//   K_MAX-1 list entries, in key order, valid ones first: each a PED and a payload slot) with
//   its length, and the symbols of the current child of every slot of its payload table. The
//   store keeps the entries in a shift register and the slots' symbols in a table of its own
//   (copied slot by slot, no read by slot at the load), and sends one path per cycle, first
//   one first, its symbols read from that table by the entry's slot, with the vector number,
//   the level, the index and a last flag. It is free again when the last one has left (a list
//   of length 0 leaves it free). Only the symbols of layers LAYER_LO .. NT_MAX-1 are kept: the
//   layers below are not decided at this level (their symbols are 0).
// Latency: the first path is offered in the cycle after the load.
// Throughput: one path per cycle.
// Handshakes: load_i only while free_o; output valid/ready (valid from flops; the path through
//   one table read by a slot that is a flop).
module vtm_kb_dpq
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX    = 16,
    parameter int unsigned LAYER_LO = 0,   // lowest layer with a decided symbol at this level
    parameter int unsigned SLOTS    = 16   // slots of the NC loop's payload table
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Load from the NC loop
    input  logic                        load_i,
    input  logic           [ VID_W-1:0] load_vid_i,
    input  logic           [ LVL_W-1:0] load_level_i,
    // verilator lint_off UNUSEDSIGNAL
    input  vtm_kb_nc_ent_t [ K_MAX-2:0] load_ent_i,    // PED and slot; the rank is not read
    input  vtm_path_sym_t  [ SLOTS-1:0] load_tab_i,    // symbols of layers below LAYER_LO are 0
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [RANK_W-1:0] load_cnt_i,
    output logic                        free_o,
    // Discarded paths to the DP unit
    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output vtm_lane_dp_t                out_o
);

  if ((K_MAX < 2) || (K_MAX > K_LIMIT)) begin : gen_k_check
    $error("vtm_kb_dpq: K_MAX must be 2 .. K_LIMIT");
  end
  if (LAYER_LO >= NT_MAX) begin : gen_layer_check
    $error("vtm_kb_dpq: LAYER_LO must be below NT_MAX");
  end
  if (SLOTS > (1 << NC_SLOT_W)) begin : gen_slot_check
    $error("vtm_kb_dpq: SLOTS must fit NC_SLOT_W");
  end

  // A stored entry: the PED and the slot; a slot's decided symbols.
  typedef struct packed {
    logic [PED_W-1:0]     ped;
    logic [NC_SLOT_W-1:0] slot;
  } sent_t;

  typedef vtm_csym_t [NT_MAX-1:LAYER_LO] ssym_t;

  sent_t [ K_MAX-2:0] ent_q;
  ssym_t [ SLOTS-1:0] tab_q;
  logic  [RANK_W-1:0] left_q;  // paths still to send
  logic  [RANK_W-1:0] idx_q;
  logic  [ VID_W-1:0] vid_q;
  logic  [ LVL_W-1:0] level_q;
  logic               pop;

  assign pop = out_valid_o & out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      idx_q  <= '0;
    end else if (load_i) begin
      left_q <= load_cnt_i;
      idx_q  <= '0;
    end else if (pop) begin
      left_q <= left_q - RANK_W'(1'b1);
      idx_q  <= idx_q + RANK_W'(1'b1);
    end
  end

  // The entries move one place toward the output per pop; the table is loaded slot by slot.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int unsigned j = 0; j < K_MAX - 1; j++) begin
        ent_q[j].ped  <= load_ent_i[j].key.ped;
        ent_q[j].slot <= load_ent_i[j].slot;
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        tab_q[s] <= load_tab_i[s][NT_MAX-1:LAYER_LO];
      end
      vid_q   <= load_vid_i;
      level_q <= load_level_i;
    end else if (pop) begin
      for (int unsigned j = 0; j + 1 < K_MAX - 1; j++) begin
        ent_q[j] <= ent_q[j+1];
      end
    end
  end

  assign free_o      = (left_q == '0);
  assign out_valid_o = (left_q != '0);
  always_comb begin
    out_o.vid                         = vid_q;
    out_o.level                       = level_q;
    out_o.idx                         = idx_q;
    out_o.last                        = (left_q == RANK_W'(1'b1));
    out_o.path                        = '0;
    out_o.path.ped                    = ent_q[0].ped;
    out_o.path.sym[NT_MAX-1:LAYER_LO] = tab_q[ent_q[0].slot];
  end

endmodule
