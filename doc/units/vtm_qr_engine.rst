vtm_qr_engine (QR engine)
=========================

RTL folder: ``rtl/qr``. This page gives the unit's contract.

Function
   QR decomposition of one NR x NT H by CORDIC Givens rotations, with the tile's y vectors rotated
   alongside so that z = Q^H y comes out without forming Q (the thesis, sections 5.4 to 5.6). The
   algorithm, number formats, rounding and saturation are in ``spec/qr``.

Interfaces (names fixed)
   - ``tb_qr_valid_i``, ``tb_qr_ready_o``, ``tb_qr_data_i`` (``vtm_qr_in_t``).
   - ``qr_dist_valid_o``, ``qr_dist_ready_i``, ``qr_dist_data_o`` (``vtm_qr_vec_t``): one z vector
     per transfer, R repeated.
   - ``qr_rep_valid_o``, ``qr_rep_ready_i``, ``qr_rep_rec_o`` (``vtm_qr_pkg::vtm_dirrec_t``): one
     direction record per H, to the rotation replay.
   - Parameter MOD_MAX.

Contract
   - One H and up to four y vectors accepted every 40 cycles; H-in to R-out latency within 200
     cycles; fewer passes for smaller NT.
   - Output R upper triangular with a real non-negative diagonal, multiplied by the constellation
     normalisation constant; z not scaled; both Q5.10.
   - Tiles leave in the order they entered; ``hdr`` and ``err`` travel with the vectors.
   - Bit-exact with the reference model for every legal input, including zero and
     rank-deficient columns.

Microarchitecture
-----------------

Not written yet.
