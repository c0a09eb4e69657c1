// tilebuf_rep_item: one y vector the tile buffer handed to the rotation replay, with the cycle
// of its transfer and the cycle in which it was first offered (tb_rep_valid high).
class tilebuf_rep_item;
  vtm_rep_in_t data;
  longint unsigned xfer_cyc;
  longint unsigned offer_cyc;
endclass
