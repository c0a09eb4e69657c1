// rep_out_item: one z vector taken from the rotation replay (vtm_rep_vec_t), with the cycle it
// was first offered (rep_dist_valid high) and the cycle of its transfer.
class rep_out_item;
  vtm_rep_vec_t data;
  longint unsigned offer_cyc;
  longint unsigned xfer_cyc;
endclass
