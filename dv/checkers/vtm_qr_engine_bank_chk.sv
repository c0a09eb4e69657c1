// vtm_qr_engine_bank_chk: assertions for the QR engine's shared register bank (vtm_qr_bank),
//   bound into every instance (bind at the end).
// Function: a claim happens only while a slot is free; a release names a slot holding a tile
//   and never the one claimed in the same cycle; every processor write targets a slot holding a
//   tile; no two processors write the same word in one cycle.
module vtm_qr_engine_bank_chk
  import vtm_pkg::*;
  import vtm_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 6
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        free_any_o,
    input logic       [ QR_SLOT_W-1:0] free_slot_o,
    input logic                        claim_valid_i,
    input logic                        release_valid_i,
    input logic       [ QR_SLOT_W-1:0] release_slot_i,
    input vtm_qr_wr_t [QR_WRITERS-1:0] wr_i,
    input logic       [     SLOTS-1:0] busy_o
);

  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_valid_i |-> free_any_o)
  else $error("%m: claim without a free slot");

  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid_i |-> (int'(release_slot_i) < SLOTS) && busy_o[release_slot_i]
      && !(claim_valid_i && (free_slot_o == release_slot_i)))
  else $error("%m: release of a free slot");

  for (genvar k = 0; k < QR_WRITERS; k++) begin : gen_wr
    a_wr_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_i[k].valid |-> (int'(wr_i[k].slot) < SLOTS) && busy_o[wr_i[k].slot])
    else $error("%m: writer %0d writes a free slot", k);

    for (genvar m = k + 1; m < QR_WRITERS; m++) begin : gen_pair
      a_no_double_write :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_i[k].valid && wr_i[m].valid && (wr_i[k].slot == wr_i[m].slot)
          && (wr_i[k].col == wr_i[m].col) |-> (wr_i[k].we & wr_i[m].we) == '0)
      else $error("%m: writers %0d and %0d write the same word", k, m);
    end
  end

endmodule

bind vtm_qr_bank vtm_qr_engine_bank_chk #(
    .SLOTS(SLOTS)
) u_vtm_qr_engine_bank_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .free_any_o     (free_any_o),
    .free_slot_o    (free_slot_o),
    .claim_valid_i  (claim_valid_i),
    .release_valid_i(release_valid_i),
    .release_slot_i (release_slot_i),
    .wr_i           (wr_i),
    .busy_o         (busy_o)
);
