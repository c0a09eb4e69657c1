vtm_rot_replay (Rotation replay)
================================

RTL folder: not created yet. This page gives the unit's contract.

This unit is not built in this release step; descriptors with G above Y_PER_TILE are rejected
until it is (:doc:`../known-issues`).

Function
   Stores the direction record of each H (the direction bits and coarse-rotation flags of every
   vectoring, the group and the number of vectors still to come) and applies the same rotation
   sequence to further y vectors of the group (``TILE_Y`` tiles), bit-exact with the QR engine's
   own y path.

Contract
   - One y vector per 4 cycles.
   - When the direction store is full the QR engine stalls (``qr_rep_ready_i`` low); a record is
     freed after its group's last vector.
   - Outputs merge with the QR engine's outputs in tile order at the distributor.

Microarchitecture
-----------------

Not written yet.
