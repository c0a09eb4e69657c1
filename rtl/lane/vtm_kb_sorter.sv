// vtm_kb_sorter: insertion sorter of first children (PE II of the thesis, Appendix B.6).
// Function: takes one first child per cycle and inserts its key {PED, parent rank} into a sorted
//   register list; the rest of the entry (the payload) goes once into a free slot of a payload
//   table, whose number the list entry carries. The list holds at most two vectors: the older
//   one (A) at the head and, once A is complete, the next one (B, entries marked young) behind
//   it. When A is complete it is handed to the NC loop in pairs, the two smallest first (entries
//   0 and 1 of the list with their payloads read from the table), one pair per take; after A's
//   last pair the young entries become A. A new entry is compared only with the entries of its
//   own vector, so the two vectors never mix. With PAIR_PL = 0 the pair carries keys and slots
//   only: the loop copies the payloads slot by slot from tab_o (no read by slot here), and the
//   payload of A's head, which the loop needs at its start, is held in a register of its own
//   (with one for B's head, which becomes A's when A leaves), written from the input only.
// Latency: an entry is in the list the cycle after it is accepted.
// Throughput: one insertion and one pair per cycle.
// Handshakes: in valid/ready (in_ready_o from flops: room in the list and not both vectors
//   complete); pair_valid_o says A is complete and has entries left; the loop raises
//   pair_take_i only while pair_valid_o is high. hd_pl_o is A's head payload until A's first
//   pair is taken.
module vtm_kb_sorter
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter  int unsigned K_MAX   = 16,
    // The hand-over pair carries the payloads (read by slot); 0: keys and slots only
    parameter  bit          PAIR_PL = 1'b1,
    // Parent symbols not decided at this level (the low PSYM_LO of the path): not kept
    parameter  int unsigned PSYM_LO = 0,
    localparam int unsigned LEN     = K_MAX + 2
) (
    input logic clk_i,
    input logic rst_ni,
    // First children from the FC block
    input logic in_valid_i,
    output logic in_ready_o,
    input vtm_kb_ent_t in_ent_i,
    input logic in_last_i,
    // Pairwise hand-over to the NC loop
    output logic pair_valid_o,
    output vtm_kb_ent_t [1:0] pair_o,
    output logic pair_two_o,  // pair_o[1] belongs to A as well
    output logic pair_last_o,
    input logic pair_take_i,
    output logic [1:0][SRT_SLOT_W-1:0] pair_slot_o,  // the pair's payload slots
    output vtm_kb_pl_t [LEN-1:0] tab_o,  // the payload table, slot by slot
    output vtm_kb_pl_t hd_pl_o,  // payload of A's head (see Handshakes)
    // Fill level, for the stage's empty condition and the checker
    output logic [KCNT_W:0] count_o
);

  // Two places beyond K_MAX (LEN) let the next vector's first children enter while a full
  // vector waits for the cycle its hand-over starts (no bubble at K = K_MAX).
  localparam int unsigned CW = KCNT_W + 1;
  localparam int unsigned SW = SRT_SLOT_W;

  if ((K_MAX < 2) || (K_MAX > K_LIMIT)) begin : gen_k_check
    $error("vtm_kb_sorter: K_MAX must be 2 .. K_LIMIT");
  end
  if (PSYM_LO > 2 * NT_MAX) begin : gen_psym_check
    $error("vtm_kb_sorter: PSYM_LO must be at most 2 NT_MAX");
  end

  // Entries 0 .. n_a-1 belong to A, n_a .. n_a+n_b-1 to B (young), the rest are empty. Each
  // entry in the list owns one slot of the payload table; free_q marks the others.
  vtm_kb_srt_ent_t [LEN-1:0] list_q;
  vtm_kb_srt_ent_t [LEN-1:0] list_d;
  vtm_kb_pl_t      [LEN-1:0] pl_q;
  logic            [LEN-1:0] free_q;
  logic            [LEN-1:0] free_d;
  logic            [ CW-1:0] n_a_q;
  logic            [ CW-1:0] n_a_d;
  logic            [ CW-1:0] n_b_q;
  logic            [ CW-1:0] n_b_d;
  logic                      a_done_q;
  logic                      a_done_d;
  logic                      b_done_q;
  logic                      b_done_d;

  logic                      ins;
  logic                      ins_young;
  logic                      take;
  logic                      a_leaves;
  logic            [    1:0] drop;  // entries leaving at the head: 0, 1 or 2
  logic            [LEN-1:0] ahead;  // entry ahead of the new one in the list order
  logic            [ CW-1:0] n_all;
  vtm_kb_srt_ent_t           in_key;  // the new entry: its key and its slot
  logic            [LEN-1:0] alloc;  // one-hot: the lowest free slot

  assign take       = pair_take_i & pair_valid_o;
  assign a_leaves   = take & (n_a_q <= CW'(2'd2));
  assign drop       = take ? ((n_a_q >= CW'(2'd2)) ? 2'd2 : 2'd1) : 2'd0;
  assign n_all      = n_a_q + n_b_q;
  assign in_ready_o = (n_all < CW'(LEN)) & ~(a_done_q & b_done_q);
  assign ins        = in_valid_i & in_ready_o;
  // A complete vector in the list means the new entry belongs to the next one.
  assign ins_young  = a_done_q;

  // ---------------------------------------------------------------------------------------------
  // Payload table. The list holds n_all < LEN entries when an entry is accepted, so a slot is
  // free; the slots of the entries leaving in the same cycle are freed at its end.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic found;
    alloc       = '0;
    found       = 1'b0;
    in_key.key  = kb_ent_key(in_ent_i);
    in_key.slot = '0;
    for (int unsigned s = 0; s < LEN; s++) begin
      if (free_q[s] && !found) begin
        alloc[s]    = 1'b1;
        in_key.slot = SW'(s);
        found       = 1'b1;
      end
    end
  end

  always_comb begin
    free_d = free_q;
    if (ins) begin
      free_d = free_d & ~alloc;
    end
    for (int unsigned s = 0; s < LEN; s++) begin
      if ((drop != 2'd0) && (list_q[0].slot == SW'(s))) begin
        free_d[s] = 1'b1;
      end
      if ((drop == 2'd2) && (list_q[1].slot == SW'(s))) begin
        free_d[s] = 1'b1;
      end
    end
  end

  vtm_kb_pl_t in_pl;

  assign in_pl = kb_pl_mask(kb_ent_pl(in_ent_i), PSYM_LO);

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < LEN; s++) begin
      if (ins && alloc[s]) begin
        pl_q[s] <= in_pl;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Key list. Entries of A are ahead of every entry of B; within a vector the smaller key is
  // ahead.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < LEN; i++) begin
      if (CW'(i) >= n_all) begin
        ahead[i] = 1'b0;
      end else if (ins_young && (CW'(i) < n_a_q)) begin
        ahead[i] = 1'b1;
      end else begin
        ahead[i] = kb_key_lt(1'b1, list_q[i].key, 1'b1, in_key.key);
      end
    end
  end

  // Position j takes entry j + drop while that one stays ahead of the new entry, the new entry
  // at the boundary, else the entry one place further up. ahead[] is a thermometer (ones
  // first), and the entries that leave at the head are all ahead. The list and ahead[] are
  // extended by one place below (ahead, empty) and two above (not ahead, empty), so that every
  // index is a constant for each value of drop.
  logic            [LEN+2:0] a_x;
  vtm_kb_srt_ent_t [LEN+2:0] e_x;

  always_comb begin
    a_x = {2'b00, ahead, 1'b1};
    e_x = '0;
    for (int unsigned i = 0; i < LEN; i++) begin
      e_x[i+1] = list_q[i];
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < LEN; j++) begin
      logic            q_ahead;
      logic            prev_ahead;
      vtm_kb_srt_ent_t q_ent;
      vtm_kb_srt_ent_t prev_ent;
      case (drop)
        2'd1: begin
          q_ahead    = a_x[j+2];
          prev_ahead = a_x[j+1];
          q_ent      = e_x[j+2];
          prev_ent   = e_x[j+1];
        end
        2'd2: begin
          q_ahead    = a_x[j+3];
          prev_ahead = a_x[j+2];
          q_ent      = e_x[j+3];
          prev_ent   = e_x[j+2];
        end
        default: begin
          q_ahead    = a_x[j+1];
          prev_ahead = a_x[j];
          q_ent      = e_x[j+1];
          prev_ent   = e_x[j];
        end
      endcase
      if (!ins || q_ahead) begin
        list_d[j] = q_ent;
      end else if (prev_ahead) begin
        list_d[j] = in_key;
      end else begin
        list_d[j] = prev_ent;
      end
    end
  end

  // After A's last pair the entries of B are the older vector.
  always_comb begin
    if (a_leaves) begin
      n_a_d    = n_b_q + CW'(ins & ins_young);
      n_b_d    = '0;
      a_done_d = b_done_q | (ins & ins_young & in_last_i);
      b_done_d = 1'b0;
    end else begin
      n_a_d    = n_a_q - CW'(drop) + CW'(ins & !ins_young);
      n_b_d    = n_b_q + CW'(ins & ins_young);
      a_done_d = a_done_q | (ins & ~ins_young & in_last_i);
      b_done_d = b_done_q | (ins & ins_young & in_last_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_a_q    <= '0;
      n_b_q    <= '0;
      a_done_q <= 1'b0;
      b_done_q <= 1'b0;
      free_q   <= '1;
    end else begin
      n_a_q    <= n_a_d;
      n_b_q    <= n_b_d;
      a_done_q <= a_done_d;
      b_done_q <= b_done_d;
      free_q   <= free_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins || take) begin
      list_q <= list_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Hand-over: the keys and slots of entries 0 and 1; with PAIR_PL their payloads too (two table
  // reads). pair_o[1] is read only when pair_two_o is set.
  // ---------------------------------------------------------------------------------------------
  assign pair_slot_o[0] = list_q[0].slot;
  assign pair_slot_o[1] = list_q[1].slot;
  assign tab_o          = pl_q;

  if (PAIR_PL) begin : gen_pair_pl
    assign pair_o[0] = kb_ent_join(list_q[0].key, pl_q[list_q[0].slot]);
    assign pair_o[1] = kb_ent_join(list_q[1].key, pl_q[list_q[1].slot]);
    assign hd_pl_o   = pl_q[list_q[0].slot];
  end else begin : gen_pair_key
    // The head payloads of A and B, from the input only: A's changes when a new entry of A goes
    // to place 0 and when A leaves (then B's, or the new entry if it is B's head); B's when a
    // new entry of B goes to B's first place.
    vtm_kb_pl_t hpa_q;
    vtm_kb_pl_t hpb_q;
    logic       new_a_hd;
    logic       new_b_hd;
    logic       b_ahead;  // an entry of B is ahead of the new one

    always_comb begin
      b_ahead = 1'b0;
      for (int unsigned i = 0; i < LEN; i++) begin
        if (CW'(i) == n_a_q) begin
          b_ahead = ahead[i];
        end
      end
    end

    assign new_a_hd = ins & ~ins_young & ~ahead[0];
    assign new_b_hd = ins & ins_young & ~b_ahead;

    always_ff @(posedge clk_i) begin
      if (new_a_hd || a_leaves) begin
        hpa_q <= (new_a_hd || new_b_hd) ? in_pl : hpb_q;
      end
      if (new_b_hd) begin
        hpb_q <= in_pl;
      end
    end

    assign pair_o[0] = kb_ent_join(list_q[0].key, '0);
    assign pair_o[1] = kb_ent_join(list_q[1].key, '0);
    assign hd_pl_o   = hpa_q;
  end

  assign pair_valid_o = a_done_q & (n_a_q != '0);
  assign pair_two_o   = n_a_q >= CW'(2'd2);
  assign pair_last_o  = n_a_q <= CW'(2'd2);
  assign count_o      = n_all;

endmodule
