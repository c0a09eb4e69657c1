// qr_out_rec: one direction record taken from the QR engine (the 554 bits of vtm_dirrec_t),
// with the cycle it was first offered (qr_rep_valid high) and the cycle of its transfer.
class qr_out_rec;
  logic [DIRREC_BITS-1:0] rec;
  longint unsigned offer_cyc;
  longint unsigned xfer_cyc;
endclass
