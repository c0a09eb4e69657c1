// tilebuf_out_item: one element the tile buffer handed to the QR engine, with the cycle of its
// transfer and the cycle in which it was first offered (tb_qr_valid high).
class tilebuf_out_item;
  vtm_qr_in_t data;
  longint unsigned xfer_cyc;
  longint unsigned offer_cyc;
endclass
