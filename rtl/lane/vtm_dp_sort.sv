// vtm_dp_sort: DP sorter (the thesis, section 4.4.5, Fig. 4.16).
// Function: takes a vector's chosen DPs, completed to the last level, up to two per cycle in DP
//   id order (the id is the arrival position); their keys (PED, DP id) go into a register list
//   sorted by key, their symbols into a table at their id. When the vector's last pair is in,
//   the list is delivered two per cycle from the head, in ascending (PED, DP id) order, each
//   entry with its symbols read from the table by id. Every new entry has a larger id than the
//   entries already held, and path[0] of a pair a smaller id than path[1], so every comparison
//   is a strict PED comparison (the two entries of a pair are inserted one after the other
//   within the cycle). Two lists and tables (ping-pong) let one vector arrive while the other
//   one leaves. A vector without chosen DPs leaves as one transfer with valid = 2'b00, last = 1.
// Latency: the first pair leaves the cycle after the vector's last pair arrives.
// Throughput: two entries in and two out per cycle.
// Handshakes: valid/ready; in_ready_o and out_valid_o from flops; out_o from flops through the
//   table's read multiplexers.
module vtm_dp_sort
  import vtm_lane_pkg::*;
  import vtm_dp_pkg::*;
#(
    parameter int unsigned LIST_MAX = 25
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Completed chosen DPs in DP id order
    input  logic          in_valid_i,
    output logic          in_ready_o,
    input  vtm_dp_pair_t  in_i,
    // The same DPs in (PED, DP id) order
    output logic          out_valid_o,
    input  logic          out_ready_i,
    output vtm_lane_cdp_t out_o
);

  localparam int unsigned N = LIST_MAX;

  if ((N < 3) || (N > DP_LIST_MAX)) begin : gen_n_check
    $error("vtm_dp_sort: LIST_MAX must be 3 .. DP_LIST_MAX");
  end

  // The list holds keys only: the PED and the DP id, which is also the entry's place in the
  // bank's symbol table (written in arrival order, never moved). The output reads the symbols of
  // its two entries through the ids.
  typedef struct packed {
    logic [PED_W-1:0]   ped;
    logic [DP_ID_W-1:0] id;
  } ent_t;

  typedef struct packed {
    logic [N-1:0] vld;
    ent_t [N-1:0] ent;
  } list_t;

  // Inserts x_ent (when x_v) before the first entry with a larger PED or no entry.
  function automatic list_t insert(list_t l, logic x_v, ent_t x_ent);
    list_t         o;
    logic  [N-1:0] lt;
    for (int unsigned j = 0; j < N; j++) begin
      lt[j] = x_v && (!l.vld[j] || (x_ent.ped < l.ent[j].ped));
    end
    o = l;
    for (int unsigned j = 0; j < N; j++) begin
      if (lt[j]) begin
        if ((j > 0) && lt[j-1]) begin
          o.vld[j] = l.vld[j-1];
          o.ent[j] = l.ent[j-1];
        end else begin
          o.vld[j] = 1'b1;
          o.ent[j] = x_ent;
        end
      end
    end
    return o;
  endfunction

  logic          [        1:0]            vld_full_q;  // bank b holds a complete vector
  logic                                   wsel_q;
  logic                                   rsel_q;
  logic          [        1:0][    N-1:0] vld_q;
  ent_t          [        1:0][    N-1:0] ent_q;
  vtm_path_sym_t [        1:0][    N-1:0] sym_q;  // symbols by DP id
  logic          [        1:0][VID_W-1:0] vid_q;
  logic          [DP_ID_W-1:0]            id_q;  // DP id of the next arriving entry
  logic                                   in_fire;
  logic                                   out_fire;
  logic                                   out_last;
  list_t                                  ins;
  ent_t          [        1:0]            x;

  assign in_ready_o = ~vld_full_q[wsel_q];
  assign in_fire    = in_valid_i & in_ready_o;

  always_comb begin
    list_t l;
    for (int unsigned e = 0; e < 2; e++) begin
      x[e].ped = in_i.path[e].ped;
      x[e].id  = id_q + DP_ID_W'(e);
    end
    l.vld = vld_q[wsel_q];
    l.ent = ent_q[wsel_q];
    l     = insert(l, in_i.valid[0], x[0]);
    ins   = insert(l, in_i.valid[1], x[1]);
  end

  assign out_valid_o = vld_full_q[rsel_q];
  assign out_last    = ~vld_q[rsel_q][2];
  assign out_fire    = out_valid_o & out_ready_i;

  // An id at or above LIST_MAX never occurs in a valid entry (the list holds at most N); such a
  // read returns zero symbols.
  function automatic vtm_path_sym_t sym_at(vtm_path_sym_t [N-1:0] tab, logic [DP_ID_W-1:0] id);
    vtm_path_sym_t o;
    o = '0;
    for (int unsigned j = 0; j < N; j++) begin
      if (id == DP_ID_W'(j)) begin
        o = tab[j];
      end
    end
    return o;
  endfunction

  always_comb begin
    out_o             = '0;
    out_o.vid         = vid_q[rsel_q];
    out_o.valid       = vld_q[rsel_q][1:0];
    out_o.last        = out_last;
    out_o.path[0].ped = ent_q[rsel_q][0].ped;
    out_o.path[0].sym = sym_at(sym_q[rsel_q], ent_q[rsel_q][0].id);
    out_o.path[1].ped = ent_q[rsel_q][1].ped;
    out_o.path[1].sym = sym_at(sym_q[rsel_q], ent_q[rsel_q][1].id);
    out_o.id0         = ent_q[rsel_q][0].id;
  end

  // Bank control: the input bank is never the output bank (one is full, the other is not).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vld_full_q <= '0;
      wsel_q     <= 1'b0;
      rsel_q     <= 1'b0;
      vld_q      <= '0;
      id_q       <= '0;
    end else begin
      if (in_fire) begin
        vld_q[wsel_q] <= ins.vld;
        if (in_i.last) begin
          vld_full_q[wsel_q] <= 1'b1;
          wsel_q             <= ~wsel_q;
          id_q               <= '0;
        end else begin
          id_q <= id_q + DP_ID_W'(in_i.valid[0]) + DP_ID_W'(in_i.valid[1]);
        end
      end
      if (out_fire) begin
        vld_q[rsel_q] <= {2'b00, vld_q[rsel_q][N-1:2]};
        if (out_last) begin
          vld_full_q[rsel_q] <= 1'b0;
          rsel_q             <= ~rsel_q;
        end
      end
    end
  end

  // Keys: inserted on arrival, shifted by two on departure.
  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      ent_q[wsel_q] <= ins.ent;
      if (in_i.last) begin
        vid_q[wsel_q] <= in_i.vid;
      end
    end
    if (out_fire) begin
      for (int unsigned j = 0; j < N; j++) begin
        ent_q[rsel_q][j] <= (j + 2 < N) ? ent_q[rsel_q][j+2] : ent_t'('0);
      end
    end
  end

  // Symbols: written at the entry's DP id in the input bank, one or two per transfer.
  localparam logic [DP_ID_W-1:0] ID_ONE = 1;

  logic [DP_ID_W-1:0] id_nx;  // DP id of path[1]

  assign id_nx = id_q + ID_ONE;

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    localparam logic BANK = 1'(b);
    for (genvar j = 0; j < N; j++) begin : gen_ent
      localparam logic [DP_ID_W-1:0] ID = DP_ID_W'(j);
      logic wr0;
      logic wr1;
      assign wr0 = in_fire & (wsel_q == BANK) & in_i.valid[0] & (id_q == ID);
      assign wr1 = in_fire & (wsel_q == BANK) & in_i.valid[1] & (id_nx == ID);
      always_ff @(posedge clk_i) begin
        if (wr0 || wr1) begin
          sym_q[b][j] <= wr1 ? in_i.path[1].sym : in_i.path[0].sym;
        end
      end
    end
  end

endmodule
