Interfaces between units
========================

This chapter lists every struct of ``vtm_pkg`` that passes between units, the unit that drives
it, the unit that receives it, its flow control and its ordering. Field widths are those of the
package, sized for the largest shipped configuration; both configurations share them.

Flow control
------------

valid/ready
   The source holds ``valid`` and the data stable until the cycle in which ``valid`` and
   ``ready`` are both high (the transfer). ``valid`` must not depend combinationally on
   ``ready``. Every valid/ready port is checked by the bound handshake checker
   ``vtm_hs_chk`` (valid held and data stable while not ready; no X on valid out of reset).
credit
   The source sends only while it holds a credit and takes one credit per transfer; the receiver
   has no ready and returns one credit per freed entry as a single-cycle pulse. The initial credit
   count equals the receiver's buffer depth.
pulse
   A single-cycle valid with no ready; the receiver accepts it in every cycle.
level
   A signal held until its owner changes it; no handshake.

Derived widths used below: ``CTX_W`` 4, ``RING_W`` 3, ``QR_IDX_W`` 1, ``TB_ELEM_W`` 5, ``NT_W`` 3,
``NR_W`` 3, ``K_W`` 5, ``YT_W`` 3, ``VCOUNT_W`` 20, ``LLR_BYTES_W`` 6, ``SEQ_W`` 16,
``DP_CNT_W`` 8, ``RETIRE_CNT_W`` 9, ``AXI_AW`` 40.

Summary
-------

======================  =================  ===================  ============  ====================
Struct                  Driver             Receiver             Flow control  Order
======================  =================  ===================  ============  ====================
vtm_fetch_cmd_t         vtm_job_mgr        vtm_rd_dma           valid/ready   issue order
vtm_tb_beat_t, data     vtm_rd_dma         vtm_tile_buf[e]      pulse         in order per read ID
vtm_desc_beat_t, data   vtm_rd_dma         vtm_job_mgr          valid/ready   in order per ring
vtm_rd_err_t            vtm_rd_dma         vtm_job_mgr          pulse         once per failing burst
vtm_tile_cmd_t          vtm_job_mgr        vtm_tile_buf[e]      valid/ready   slot order
slot free (slot)        vtm_tile_buf[e]    vtm_job_mgr          pulse         release order
vtm_dist_order_t        vtm_job_mgr        vtm_rz_dist          valid/ready   tile dispatch order
vtm_rec_free_t          vtm_rz_dist        vtm_job_mgr          pulse         group end order
vtm_qr_in_t             vtm_tile_buf[e]    vtm_qr_engine[e]     valid/ready   input schedule
vtm_rep_in_t            vtm_tile_buf[e]    vtm_rot_replay[e]    valid/ready   TILE_Y tile order
vtm_qr_vec_t            vtm_qr_engine[e]   vtm_rz_dist          valid/ready   tile order
record, vtm_tile_hdr_t  vtm_qr_engine[e]   vtm_rot_replay[e]    valid/ready   TILE_H tile order
vtm_rep_vec_t           vtm_rot_replay[e]  vtm_rz_dist          valid/ready   y arrival order
vtm_lane_in_t           vtm_rz_dist        vtm_lane[l]          credit        sequence order
lane credit             vtm_lane[l]        vtm_rz_dist          credit pulse  pop order
vtm_lane_out_t          vtm_lane[l]        vtm_out_reorder      valid/ready   any
vtm_wr_vec_t            vtm_out_reorder    vtm_wr_dma           valid/ready   sequence order
vtm_retire_t            vtm_wr_dma         vtm_job_mgr          pulse         AW order of bursts
vtm_status_wr_t         vtm_job_mgr        vtm_wr_dma           valid/ready   ring order
vtm_status_ack_t        vtm_wr_dma         vtm_job_mgr          pulse         B response order
vtm_ctx_mask_t          vtm_job_mgr        dist, lanes, wr DMA  level         none
======================  =================  ===================  ============  ====================

The register file and the job manager exchange ring configuration, control pulses, state and
interrupt events over the structs of ``rtl/regs/vtm_regs_pkg.sv`` (``vtm_ring_cfg_t``,
``vtm_ring_cmd_t``, ``vtm_ring_stat_t``, ``vtm_ring_evt_t``), fixed by the designs of those units.
The same holds for the register request and response between ``vtm_apb_cdc`` and ``vtm_regs``
(``vtm_reg_req_t``, ``vtm_reg_rsp_t``; the debug unit sees the same request and answers the
windows at and above 0x400 with a ``vtm_reg_rsp_t`` that ``vtm_regs`` selects), for the
direction record between a QR engine and its rotation replay (``vtm_qr_pkg::vtm_dirrec_t``,
defined with the QR engine, valid/ready, with the header of its TILE_H tile beside it on
``qr_rep_hdr_o``), and for the events the debug unit observes (``vtm_dbg_pkg::vtm_dbg_evt_t``,
gathered in ``vtm_top`` from the handshakes between the units, and the job manager's
``vtm_jm_pkg::vtm_jm_dbg_evt_t``): the debug unit drives no ready and no credit.

Common sub-structs
------------------

vtm_sample_t (32 bits)
   ``re`` bits 15:0, ``im`` bits 31:16, each signed 16-bit Q4.11 (:doc:`memory_formats`). Same
   layout as one sample in memory.
vtm_rz_cplx_t (32 bits)
   ``re`` and ``im``, each signed 16-bit Q5.10.
vtm_rmat_t
   ``[NT_MAX][NT_MAX]`` of ``vtm_rz_cplx_t``: R, upper triangular, real non-negative diagonal
   (``im`` = 0), zero below the diagonal and outside the job's NT x NT, scaled by the
   constellation normalisation constant.
vtm_zvec_t
   ``[NT_MAX]`` of ``vtm_rz_cplx_t``: z, entries 0 .. NT-1 used, the rest zero. Not scaled.
vtm_det_params_t
   ``nt`` (1 .. NT_MAX), ``nr`` (nt .. NR_MAX), ``modu`` (``vtm_mod_e``), ``k`` (1 .. K_MAX),
   ``scale`` (16-bit unsigned Q8.8), ``clip`` (7 bits, 1 .. 127), ``llr_inv`` (the CTRL[0]
   value sampled when the job started in its ring's tile generator; constant for the whole job).
vtm_tile_hdr_t
   ``ctx``, ``ring``, ``kind`` (``TILE_H`` or ``TILE_Y``), ``params``, ``nvec`` (y vectors in the
   tile, 1 .. Y_PER_TILE), ``vec_first`` (job index of the tile's first vector), ``llr_addr``
   (LLR byte address of the tile's first vector), ``llr_bytes`` (NT * m), ``group_last`` (last
   tile of its H group), ``rec`` (the group's record entry of the engine, used when the group has
   more than one tile, else 0), ``rec_gen`` (generation bit of that entry's allocation),
   ``job_last`` (last tile of the job), ``capture`` (descriptor capture flag).
vtm_vec_tag_t
   ``ctx``, ``ring``, ``seq`` (global sequence number), ``vec_index`` (index in the job),
   ``llr_addr`` (LLR byte address of this vector), ``llr_bytes``, ``job_last`` (last vector of
   the job), ``killed`` (retire without writing), ``capture``.
vtm_llr_vec_t
   ``[LLR_PER_VEC_MAX]`` bytes; byte b is the LLR at ``llr_addr + b`` (layer-major, then bit
   b0 .. b(m-1)). The lane drives the bytes at and above ``llr_bytes`` (NT * m) to 0; the write
   DMA writes only the first ``llr_bytes``.

Read path
---------

vtm_fetch_cmd_t: vtm_job_mgr to vtm_rd_dma, valid/ready
   ``addr`` (byte address, multiple of 4), ``nbytes`` (multiple of 4, 4 .. 4096), ``dest``
   (``FETCH_DESC`` or ``FETCH_TILE``), ``ctx``, ``ring``, and for tiles ``engine``, ``slot`` and
   ``elem`` (first complex element in the slot). Descriptor fetches are 64 bytes at a 64-byte
   aligned address. Per tile the job manager issues the H fetch (``elem`` 0, NR * NT * 4 bytes)
   and then either one fetch of the whole y run when Y_STRIDE equals NR * 4 (``elem``
   TB_Y_OFFSET, n * NR * 4 bytes) or one fetch per y vector (``elem`` TB_Y_OFFSET + j * NR). The
   read DMA issues the bursts of each command in command order.
vtm_tb_beat_t and data: vtm_rd_dma to vtm_tile_buf[engine], pulse
   One per returning R beat of a tile fetch. ``engine``, ``slot``, ``elem_lane0`` (slot element of
   beat lane 0, modulo 2^TB_ELEM_W: for an unaligned start the aligned-down beat begins before the
   fetch's first element), ``lane_valid`` (32-bit lanes of the beat that belong to the fetch),
   ``err`` (RRESP was SLVERR or DECERR). The data port beside it is AXI_DW bits; complex element j
   of the beat is in bits 32j+31:32j. The tile buffer accepts a beat in every cycle. Beats of
   different read IDs may interleave; beats of one ID arrive in address order.
vtm_desc_beat_t and data: vtm_rd_dma to vtm_job_mgr, valid/ready (ready tied to 1 in vtm_top)
   ``ring``, ``beat`` (index of the AXI beat within the 64-byte aligned descriptor: 0 .. 3 for a
   128-bit bus, 0 .. 7 for a 64-bit bus), ``last``, ``err``. The data port is AXI_DW bits wide and
   beat ``b`` holds descriptor bytes ``b * AXI_DW/8`` onwards, little endian. The job manager
   accepts a beat in every cycle: a ring fetches a descriptor only into its empty one-descriptor
   buffer, so ``vtm_top`` ties the read DMA's descriptor ready to 1.
vtm_rd_err_t: vtm_rd_dma to vtm_job_mgr, pulse
   ``ctx`` and ``addr`` (ARADDR of the failing burst). Once per burst of a tile fetch whose RRESP
   was SLVERR or DECERR on any beat. Descriptor read errors are reported through
   ``vtm_desc_beat_t.err`` instead.
vtm_tile_cmd_t: vtm_job_mgr to vtm_tile_buf[engine], valid/ready
   ``hdr`` (``vtm_tile_hdr_t``), ``slot`` (a free slot, the lowest one), ``elems`` (complex
   elements the read DMA will write into the slot: NR * NT + n * NR for TILE_H, n * NR for
   TILE_Y). Sent before the tile's fetches. The slot is complete when ``elems`` elements have
   been written.
slot free: vtm_tile_buf[engine] to vtm_job_mgr, pulse
   ``tb_jm_slot_free_o`` with ``tb_jm_slot_free_slot_o``: the named slot has been read out
   completely (into the QR engine or the replay). At most one per cycle; two slots released in
   one cycle are reported in two cycles. The job manager sets the slot's free bit.
tile order: vtm_job_mgr to vtm_rz_dist, valid/ready (FIFO)
   ``vtm_dist_order_t``: engine and kind of each dispatched tile, in dispatch order. The
   distributor takes the tile's vectors from the engine's QR output (TILE_H) or replay (TILE_Y)
   and pops the entry after the tile's last vector. A full FIFO stalls dispatch; it never drops.
record free: vtm_rz_dist to vtm_job_mgr, pulse
   ``vtm_rec_free_t``: the last vector of a group with a record entry (a group's last TILE_Y
   tile) has left the distributor; the job manager frees entry ``rec`` of engine ``engine``.

QR engine and distribution
--------------------------

vtm_qr_in_t: vtm_tile_buf to vtm_qr_engine, valid/ready
   ``hdr`` (valid with ``first``), ``sample``, ``first``, ``last``, ``err`` (the tile's read error
   flag). One complex sample per transfer in the input schedule: H row i, then element i of each
   of the tile's y vectors, for i = 0 .. NR-1 (the thesis, Appendix C, Table C.1).
vtm_qr_vec_t: vtm_qr_engine to vtm_rz_dist, valid/ready
   ``hdr``, ``vec`` (0 .. nvec-1), ``last`` (last vector of the tile), ``err``, ``r`` (repeated
   with every vector of the tile), ``z``. Tiles leave an engine in the order they entered it.
vtm_rep_in_t: vtm_tile_buf to vtm_rot_replay, valid/ready
   ``hdr``, ``vec`` (0 .. nvec-1), ``last`` (last vector of the tile), ``err``, ``y`` (y[i] for
   i < NR, zero above). One whole y vector of a TILE_Y tile per transfer, the tile's vectors in
   order.
vtm_rep_vec_t: vtm_rot_replay to vtm_rz_dist, valid/ready
   ``hdr``, ``vec``, ``last``, ``err``, ``z``. No R: the distributor keeps the group's R at entry
   ``hdr.rec`` of the engine since the group's TILE_H tile. Vectors leave the replay in the order
   they arrived.
vtm_lane_in_t: vtm_rz_dist to vtm_lane, credit
   ``tag`` (``vtm_vec_tag_t``), ``params``, ``r``, ``z``. The distributor sends a vector only when
   it holds a reorder slot for it and a credit of the target lane; it chooses the lane round robin
   among the lanes that hold all their credits, else among those that hold one. ``tag.killed`` is
   set when the context's kill mask bit is set at dispatch or the tile carries a read error.
lane credit: vtm_lane to vtm_rz_dist, pulse
   ``lane_dist_credit_o``: one input FIFO entry of the lane was freed.

Output path
-----------

vtm_lane_out_t: vtm_lane to vtm_out_reorder, valid/ready
   ``tag``, ``llr``, ``dp_used`` (discarded paths that filled a minimum-PED table entry),
   ``relaxed_fills`` (entries filled by the relaxed rule). The lane sets ``tag.killed`` also when
   the kill mask bit of the vector's context is set while the vector is in the lane (the LLR
   unit ORs the bit in when the vector enters its output register). Each lane delivers its
   vectors in the order it accepted them; lanes complete vectors in any order relative to each
   other.
vtm_wr_vec_t: vtm_out_reorder to vtm_wr_dma, valid/ready
   ``tag``, ``llr``. Strictly in sequence order, one vector per transfer.
vtm_retire_t: vtm_wr_dma to vtm_job_mgr, pulse
   ``ctx``, ``nvec`` (vectors whose LLR writes have all been answered, or that were killed),
   ``addr`` (AWADDR of the failing burst, valid with ``err``), ``err`` (a BRESP of these vectors
   was SLVERR or DECERR). A write burst counts the vectors whose
   last byte it carries and is reported on its B response. Killed vectors are reported without a
   write; their reports need not be ordered relative to the context's write reports. The job
   manager only adds counts.
vtm_status_wr_t: vtm_job_mgr to vtm_wr_dma, valid/ready
   ``addr`` (descriptor address + 4 * DW_STATUS), ``data`` (the status word), ``ring``. Written as
   a single 4-byte write in a burst of its own with WSTRB on those 4 bytes.
vtm_status_ack_t: vtm_wr_dma to vtm_job_mgr, pulse
   ``ring``, ``err`` (BRESP SLVERR or DECERR). One per status write, on its B response.

Kill mask
---------

vtm_ctx_mask_t: vtm_job_mgr to vtm_rz_dist, vtm_lane and vtm_wr_dma, level
   Bit c is set (from flops, a cycle or two after the decision) when a kill of context c is
   decided (abort, an H/y read or LLR write error of the job in context c, or the failure of the
   ring's older job) and stays set until the context is freed, after its last dispatched vector
   has retired. A unit that sees the bit set for a vector marks it killed; killed vectors
   continue to flow and retire. The mask never removes an item from a pipeline.

AXI4 rules of the DMA units
---------------------------

- ARSIZE and AWSIZE are log2(AXI_DW/8) (full-width beats); ARBURST and AWBURST are INCR; ARLEN and
  AWLEN are 0 .. 15; no burst crosses a 4 KB boundary.
- Up to 16 read bursts in flight, one read ID each; an ID is reused only after its RLAST.
- Up to 8 write bursts outstanding, one write ID each. Write data of a burst is sent only after or
  together with its AW; W beats follow AW order (AXI4 has no write interleaving).
- ARCACHE, ARPROT, AWCACHE and AWPROT come from the AXI_ATTR register.
- RRESP and BRESP of SLVERR or DECERR are errors; OKAY and EXOKAY are success (the block issues
  no exclusive accesses).
