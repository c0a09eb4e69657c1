vtm_rd_dma (Read DMA)
=====================

RTL folder: ``rtl/rddma``. This page gives the unit's contract.

Function
   Turns ``vtm_fetch_cmd_t`` commands into AXI4 read bursts and steers the returning beats to the
   job manager (descriptors) or a tile buffer slot (H and y).

Interfaces
   - ``vtm_fetch_cmd_t`` from the job manager (valid/ready).
   - AXI4 AR and R channels of the top level.
   - ``vtm_tb_beat_t`` with AXI_DW data to each tile buffer (pulse).
   - ``vtm_desc_beat_t`` with AXI_DW data and ``vtm_rd_err_t`` to the job manager (pulses).
   - ARCACHE and ARPROT from AXI_ATTR.

Contract
   - Bursts split at 16 beats and at 4 KB boundaries; full-width beats, INCR.
   - An unaligned start reads from the aligned-down address and marks the leading lanes invalid;
     an unaligned end marks the trailing lanes invalid.
   - Up to 16 bursts in flight, one free read ID per burst, the ID freed at RLAST. A per-ID table
     holds the destination, the slot element of lane 0 of the next beat and the lane mask, so
     interleaved and out-of-order read data reach the right place.
   - Bursts of one command are issued in command order. Every burst completes, errors included.
   - RRESP SLVERR or DECERR: for tiles the beat's ``err`` flag is set and one ``vtm_rd_err_t`` pulse
     per failing burst goes to the job manager; for descriptors the beat's ``err`` flag is set.

Microarchitecture
-----------------

Not written yet.
