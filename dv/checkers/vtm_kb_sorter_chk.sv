// vtm_kb_sorter_chk: concurrent assertions on vtm_kb_sorter, bound into every instance (the level
//   stages' and the last-level/LLR unit's) by dv/checkers/vtm_kb_sorter_bind.sv.
// Function: valid/ready rules on the first-child input; the key list is never over-full and
//   holds at most K_MAX entries of the older vector; it is strictly sorted by {PED, parent rank}
//   within each of its two vectors; the slots of the listed entries are in range, distinct and
//   taken, every other slot is free, and a new entry takes one free slot; a hand-over pair is
//   taken only while one is offered, and each entry handed over is the entry that was accepted
//   with its key (a copy of every accepted entry kept here by slot): with PAIR_PL the pair's
//   payloads, else the table's slots the pair names and, at A's first take, the head payload.
module vtm_kb_sorter_chk
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX   = 16,
    parameter bit          PAIR_PL = 1'b1,
    parameter int unsigned LEN     = K_MAX + 2,
    parameter int unsigned CW      = KCNT_W + 1
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic                                             clk_i,
    input logic                                             rst_ni,
    // Ports
    input logic                                             in_valid_i,
    input logic                                             in_ready_o,
    input vtm_kb_ent_t                                      in_ent_i,
    input logic                                             pair_valid_o,
    input vtm_kb_ent_t     [           1:0]                 pair_o,
    input logic                                             pair_two_o,
    input logic                                             pair_last_o,
    input logic                                             pair_take_i,
    input logic            [           1:0][SRT_SLOT_W-1:0] pair_slot_o,
    input vtm_kb_pl_t      [       LEN-1:0]                 tab_o,
    input vtm_kb_pl_t                                       hd_pl_o,
    // Internals
    input vtm_kb_srt_ent_t [       LEN-1:0]                 list_q,
    input logic            [       LEN-1:0]                 free_q,
    input logic            [       LEN-1:0]                 alloc,
    input logic            [SRT_SLOT_W-1:0]                 in_slot,
    input logic                                             ins,
    input logic            [        CW-1:0]                 n_a_q,
    input logic            [        CW-1:0]                 n_b_q
    // verilator lint_on UNUSEDSIGNAL
);

  vtm_hs_chk #(
      .WIDTH($bits(vtm_kb_ent_t))
  ) u_in_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .ready_i(in_ready_o),
      .data_i (in_ent_i)
  );

  // A = entries 0 .. n_a-1, B = n_a .. n_a+n_b-1, each strictly ascending.
  logic sorted;
  logic slots_ok;

  always_comb begin
    sorted = (32'(n_a_q) + 32'(n_b_q) <= LEN) && (32'(n_a_q) <= K_MAX);
    for (int unsigned i = 0; i + 1 < LEN; i++) begin
      if ((i + 1 < 32'(n_a_q) + 32'(n_b_q)) && (i + 1 != 32'(n_a_q))) begin
        if (list_q[i].key >= list_q[i+1].key) begin
          sorted = 1'b0;
        end
      end
    end
  end

  // Every listed entry owns its own slot; the slots not listed are exactly the free ones.
  always_comb begin
    logic [LEN-1:0] used;
    slots_ok = 1'b1;
    used     = '0;
    for (int unsigned i = 0; i < LEN; i++) begin
      if (i < 32'(n_a_q) + 32'(n_b_q)) begin
        if (32'(list_q[i].slot) >= LEN) begin
          slots_ok = 1'b0;
        end else if (used[list_q[i].slot]) begin
          slots_ok = 1'b0;
        end else begin
          used[list_q[i].slot] = 1'b1;
        end
      end
    end
    if (used != ~free_q) begin
      slots_ok = 1'b0;
    end
  end

  a_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sorted)
  else $error("%m: sorter list out of order or over-full");

  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_ok)
  else $error("%m: payload slots of the list not distinct, out of range or not marked taken");

  a_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins |-> $onehot(
      alloc
  ) && ((alloc & free_q) == alloc) && (32'(in_slot) < LEN) && alloc[in_slot])
  else $error("%m: new entry without exactly one free slot");

  a_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_take_i |-> pair_valid_o)
  else $error("%m: hand-over pair taken while the sorter offers none");

  // ---------------------------------------------------------------------------------------------
  // Payload integrity: a copy of each accepted entry by its slot; an entry handed over equals
  // the copy, so the list's slot names the entry with the same key and its payload is unchanged.
  // ---------------------------------------------------------------------------------------------
  vtm_kb_ent_t [LEN-1:0] copy_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni && ins && (32'(in_slot) < LEN)) begin
      copy_q[in_slot] <= in_ent_i;
    end
  end

  // The pair's keys and slots are the list's first two entries; the payload of each is the one
  // accepted with its key: on the pair (PAIR_PL) or in the table slot it names.
  logic a_first_q;  // the next take is the first of A's vector

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_first_q <= 1'b1;
    end else if (pair_take_i) begin
      a_first_q <= pair_last_o;
    end
  end

  function automatic logic ent_ok(vtm_kb_ent_t p, vtm_kb_pl_t t, vtm_kb_ent_t c);
    if (PAIR_PL) begin
      return p == c;
    end
    return (kb_ent_key(p) == kb_ent_key(c)) && (t == kb_ent_pl(c));
  endfunction

  a_pair_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_take_i |-> (pair_slot_o[0] == list_q[0].slot) && (pair_slot_o[1] == list_q[1].slot))
  else $error("%m: hand-over slots are not those of list entries 0 and 1");

  a_pair0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_take_i && (32'(list_q[0].slot) < LEN) |->
      ent_ok(
      pair_o[0], tab_o[list_q[0].slot], copy_q[list_q[0].slot]
  ))
  else $error("%m: hand-over entry 0 differs from the entry accepted with its key");

  a_pair1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_take_i && pair_two_o && (32'(list_q[1].slot) < LEN) |->
      ent_ok(
      pair_o[1], tab_o[list_q[1].slot], copy_q[list_q[1].slot]
  ))
  else $error("%m: hand-over entry 1 differs from the entry accepted with its key");

  a_head_pl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_take_i && a_first_q && (32'(list_q[0].slot) < LEN) |->
      hd_pl_o == kb_ent_pl(
      copy_q[list_q[0].slot]
  ))
  else $error("%m: A's head payload differs from the entry accepted with the head's key");

endmodule
