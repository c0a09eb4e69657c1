// qr_out_vec: one vtm_qr_vec_t taken from the QR engine, with the cycle it was first offered
// (qr_dist_valid high) and the cycle of its transfer.
class qr_out_vec;
  vtm_qr_vec_t data;
  longint unsigned offer_cyc;
  longint unsigned xfer_cyc;
endclass
