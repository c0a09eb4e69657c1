vtm_rot_replay (Rotation replay)
================================

RTL folder: none. This unit is **not built**: there is no RTL, no test and no make target for
it. This page gives the contract it is to meet. Until it is built, descriptors with G above
Y_PER_TILE (4) are rejected with ST_BAD_DESC (:doc:`../known-issues`), every group is one
``TILE_H`` tile, and ``vtm_top`` ties each QR engine's ``qr_rep_ready_i`` to 1 and leaves the
records unread.

Function
   Applies the rotations of a group's H, recorded by the QR engine, to the group's further y
   vectors (``TILE_Y`` tiles), bit-exact with the QR engine's own y path (``spec/qr``, section
   "Direction record", paragraph "Replay"). It has no vectoring, no coarse rotation at the input
   and no R output.

Direction record
   The record is ``vtm_qr_pkg::vtm_dirrec_t`` (``rtl/qr/vtm_qr_pkg.sv``, 554 bits): the sizes
   ``nr`` and ``nt`` and, for every vectoring, its direction bits (``im[j][i].dir``,
   ``re[j].dir``) and, for the Im passes, the coarse flag (``im[j][i].coarse``). It holds
   nothing else: no group, no vector count, no job or context. The bookkeeping that ties a
   record to the y vectors that use it is the replay's own:

   - The engine offers a record on ``qr_rep_*`` (valid/ready) only for a ``TILE_H`` tile whose
     ``hdr.group_last`` is 0; a tile with ``group_last`` = 1 (every tile while G <= 4) has no
     record.
   - Records leave an engine in tile order, each no later than its tile's last output vector;
     the replay stores them per engine in arrival order.
   - The ``TILE_Y`` tiles of a group follow its ``TILE_H`` tile in dispatch order to the same
     engine; the replay applies the oldest stored record to them and frees it after the tile
     whose ``hdr.group_last`` is 1.
   - The replay uses the record's ``nr`` and ``nt`` (the same as the ``TILE_Y`` headers of the
     group, which share the descriptor's sizes).

Contract
   - One y vector per 4 cycles per engine.
   - When the direction store is full the engine's ``qr_rep_ready_i`` is low; the engine then
     accepts no first element of a further ``TILE_H`` tile that would need a second record to
     wait (``spec/qr``, "Emission"), which is how a full store stalls the QR engine.
   - Outputs merge with the QR engine's outputs in tile order at the distributor.
   - The tile buffer feeds the replay one y vector at a time for ``TILE_Y`` tiles; that port is
     not built either (:doc:`vtm_tile_buf`).

Reference model
   ``vtm_model_replay(nr, nt, dirrec, y, z)`` (``dv/model/vtm_model.h``) applies a record
   produced by ``vtm_model_qr`` to one y vector; ``make run-model_qr`` checks it against the
   z that ``vtm_model_qr`` computes for the same y.

Microarchitecture
-----------------

Not written (the unit is not built).
