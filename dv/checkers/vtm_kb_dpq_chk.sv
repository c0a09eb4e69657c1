// vtm_kb_dpq_chk: concurrent assertions on vtm_kb_dpq (a level stage's DP store), bound into
//   every instance (dv/checkers/vtm_kb_dpq_bind.sv).
// Function: the checker keeps its own copy of DP_l from the load port (each entry's PED, slot
//   and the symbols of that slot's row of the load table, layers LAYER_LO .. NT_MAX-1) and a mask
//   of the slots held. Occupancy: the store's count of paths still to send equals the copy's
//   and stays at most K_MAX-1; free and valid follow it. One-hot selects: the loaded entries'
//   slots are below SLOTS and distinct, and the slot the table is read by is in range and held.
//   No slot written while held: a load only when no slot is held. Every slot freed once: each
//   path sent names a held slot and clears it, the last one leaves the mask empty. Every path
//   sent is the copy's next entry (PED, symbols, vid, level, index, last; layers below LAYER_LO
//   0).
module vtm_kb_dpq_chk
  import vtm_pkg::*;
  import vtm_lane_pkg::*;
#(
    parameter int unsigned K_MAX    = 16,
    parameter int unsigned LAYER_LO = 0,
    parameter int unsigned SLOTS    = 16
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           load_i,
    input logic           [    VID_W-1:0] load_vid_i,
    input logic           [    LVL_W-1:0] load_level_i,
    input vtm_kb_nc_ent_t [    K_MAX-2:0] load_ent_i,
    input vtm_path_sym_t  [    SLOTS-1:0] load_tab_i,
    input logic           [   RANK_W-1:0] load_cnt_i,
    input logic                           free_o,
    input logic                           out_valid_o,
    input logic                           out_ready_i,
    input vtm_lane_dp_t                   out_o,
    // Internal: paths still to send, and the slot the table is read by
    input logic           [   RANK_W-1:0] left,
    input logic           [NC_SLOT_W-1:0] sel_slot
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned NE = K_MAX - 1;
  localparam int unsigned SymW = (NT_MAX - LAYER_LO) * $bits(vtm_csym_t);

  // The layers a level decides, as a flat vector.
  function automatic logic [SymW-1:0] kept(vtm_path_sym_t s);
    return s[NT_MAX-1:LAYER_LO];
  endfunction

  logic [       NE-1:0][    PED_W-1:0] sh_ped_q;
  logic [       NE-1:0][     SymW-1:0] sh_sym_q;
  logic [       NE-1:0][NC_SLOT_W-1:0] sh_slot_q;
  logic [   RANK_W-1:0]                sh_cnt_q;  // paths loaded
  logic [   RANK_W-1:0]                sh_idx_q;  // next path to send
  logic [    VID_W-1:0]                sh_vid_q;
  logic [    LVL_W-1:0]                sh_level_q;
  logic [    SLOTS-1:0]                held_q;
  logic                                pop;
  logic [   RANK_W-1:0]                sh_left;
  logic [NC_SLOT_W-1:0]                pop_slot;
  logic                                load_slots_ok;

  assign pop      = out_valid_o & out_ready_i;
  assign sh_left  = sh_cnt_q - sh_idx_q;
  assign pop_slot = sh_slot_q[32'(sh_idx_q)%NE];

  // Slots of the loaded entries: in range and pairwise distinct.
  always_comb begin
    load_slots_ok = 1'b1;
    for (int unsigned j = 0; j < NE; j++) begin
      if (j < 32'(load_cnt_i)) begin
        load_slots_ok = load_slots_ok && (32'(load_ent_i[j].slot) < SLOTS);
        for (int unsigned i = 0; i < j; i++) begin
          load_slots_ok = load_slots_ok && (load_ent_i[i].slot != load_ent_i[j].slot);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_cnt_q <= '0;
      sh_idx_q <= '0;
      held_q   <= '0;
    end else if (load_i) begin
      sh_cnt_q <= load_cnt_i;
      sh_idx_q <= '0;
      held_q   <= '0;
      for (int unsigned j = 0; j < NE; j++) begin
        if ((j < 32'(load_cnt_i)) && (32'(load_ent_i[j].slot) < SLOTS)) begin
          held_q[load_ent_i[j].slot] <= 1'b1;
        end
      end
    end else if (pop && (sh_left != '0)) begin
      sh_idx_q <= sh_idx_q + RANK_W'(1);
      if (32'(pop_slot) < SLOTS) begin
        held_q[pop_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      sh_vid_q   <= load_vid_i;
      sh_level_q <= load_level_i;
      for (int unsigned j = 0; j < NE; j++) begin
        sh_ped_q[j]  <= load_ent_i[j].key.ped;
        sh_slot_q[j] <= load_ent_i[j].slot;
        sh_sym_q[j]  <= kept(load_tab_i[32'(load_ent_i[j].slot)%SLOTS]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Occupancy.
  // ---------------------------------------------------------------------------------------------
  a_occ_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> (32'(load_cnt_i) <= NE))
  else $error("%m: DP_l of %0d paths loaded, at most %0d", load_cnt_i, NE);

  a_occ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (left == sh_left) && (32'(left) <= NE) && (free_o == (left == '0))
      && (out_valid_o == (left != '0)) && ($countones(
      held_q
  ) == 32'(sh_left)))
  else $error("%m: %0d paths left in the store, %0d by the loads and sends", left, sh_left);

  // ---------------------------------------------------------------------------------------------
  // One-hot selects: distinct slots in range; the read select is a held slot.
  // ---------------------------------------------------------------------------------------------
  a_load_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> load_slots_ok)
  else $error("%m: DP_l loaded with a slot out of range or twice");

  a_sel_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (32'(sel_slot) < SLOTS) && held_q[32'(sel_slot)%SLOTS]
                      && (sel_slot == pop_slot))
  else $error("%m: table read by slot %0d, the next path's slot is %0d", sel_slot, pop_slot);

  // ---------------------------------------------------------------------------------------------
  // No slot written while held; every slot freed once.
  // ---------------------------------------------------------------------------------------------
  a_no_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> (held_q == '0))
  else $error("%m: table loaded while %0d slots are held", $countones(held_q));

  a_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop |-> (sh_left != '0) && held_q[32'(pop_slot)%SLOTS]
              && (out_o.last == (sh_left == RANK_W'(1))))
  else $error("%m: path sent for slot %0d, which is not held", pop_slot);

  // ---------------------------------------------------------------------------------------------
  // The path sent is the copy's next entry.
  // ---------------------------------------------------------------------------------------------
  logic out_low_zero;

  always_comb begin
    out_low_zero = 1'b1;
    for (int unsigned j = 0; j < LAYER_LO; j++) begin
      out_low_zero = out_low_zero && (out_o.path.sym[j] == '0);
    end
  end

  a_out_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (out_o.path.ped == sh_ped_q[32'(sh_idx_q)%NE])
                      && (kept(
      out_o.path.sym
  ) == sh_sym_q[32'(sh_idx_q)%NE]) && out_low_zero && (out_o.vid == sh_vid_q) &&
      (out_o.level == sh_level_q) && (out_o.idx == sh_idx_q))
  else
    $error(
        "%m: discarded path %0d of vector %0d differs from the entry loaded", sh_idx_q, sh_vid_q
    );

endmodule
