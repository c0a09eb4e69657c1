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

Files: ``rtl/rddma/vtm_rd_dma.sv`` (top), ``vtm_rd_split.sv`` (command splitter,
AR issue), ``vtm_rd_resp.sv`` (read-ID table, R routing), ``vtm_rd_pkg.sv`` (the burst record);
file list ``rtl/rddma/rddma.f``. Parameters AXI_DW (64 or 128) and NUM_QR (1 .. QR_LIMIT),
checked at elaboration. Assertions: ``dv/checkers/vtm_rd_dma_chk.sv``, bound by
``vtm_rd_dma_bind.sv`` (file list ``dv/checkers/rtl_dma_chk.f``).

Ports
   - ``clk_i``, ``rst_ni`` (in): core clock, asynchronous active-low reset
   - ``regs_rd_arcache_i[3:0]`` (in): ARCACHE from AXI_ATTR (sampled with each burst)
   - ``regs_rd_arprot_i[2:0]`` (in): ARPROT from AXI_ATTR (sampled with each burst)
   - ``jm_rd_fetch_valid_i`` (in): fetch command valid
   - ``jm_rd_fetch_ready_o`` (out): fetch command ready
   - ``jm_rd_fetch_i`` (in): ``vtm_fetch_cmd_t``
   - ``rd_jm_desc_valid_o`` (out): descriptor beat valid
   - ``rd_jm_desc_ready_i`` (in): descriptor beat ready (tie high for a job manager that takes every
     beat)
   - ``rd_jm_desc_beat_o`` (out): ``vtm_desc_beat_t``
   - ``rd_jm_desc_data_o[AXI_DW]`` (out): descriptor beat data
   - ``rd_jm_err_valid_o`` (out): read error pulse, once per failing tile burst
   - ``rd_jm_err_o`` (out): ``vtm_rd_err_t`` {ctx, ARADDR of the burst}
   - ``rd_tb_valid_o[NUM_QR]`` (out): beat strobe per tile buffer (one-hot or zero)
   - ``rd_tb_beat_o`` (out): ``vtm_tb_beat_t`` (shared by all tile buffers)
   - ``rd_tb_data_o[AXI_DW]`` (out): beat data (shared)
   - ``m_axi_ar*`` (both): arid[4], araddr[40], arlen[8], arsize[3], arburst[2], arcache[4],
     arprot[3], arvalid (out), arready (in)
   - ``m_axi_r*`` (both): rid[4], rdata[AXI_DW], rresp[2], rlast, rvalid (in), rready (out)

Command splitter (``vtm_rd_split``)
   One command register. At intake it computes the command's beat count
   ``(lane0 + nbytes/4 + L - 1) >> log2 L`` (L = AXI_DW/32 lanes, lane0 = start lane), the last
   lane ``lane0 + nbytes/4 - 1 mod L`` and the slot element of lane 0 of the first beat
   (``elem - lane0`` modulo 2^TB_ELEM_W; for a descriptor fetch the word index of lane 0 inside
   the 64-byte block). Each cycle it cuts one burst from the held state {beat address, beats
   left, lane-0 element}: length min(16, beats left, beats to the page end), where only the last
   16-beat block of a 4 KB page can reach the page end (a 4 KB page is a whole number of 16-beat
   blocks at both bus widths), so the cap is ``16 - baddr[3:0]`` there and 16 elsewhere: an
   AND of the block index bits, a 4-bit subtract, one compare and a 9/10-bit subtract per cycle.
   The burst takes the lowest free read ID (priority encoder over the 16 free flags) and writes
   its record {dest, ctx, ring, engine, slot, lane-0 element, first lane (first burst only), last
   lane (last burst only), ARADDR} into the table in the cycle it enters the AR skid buffer; the
   table entry therefore exists before the AR reaches the bus. The next command is taken in the
   cycle the last burst of the current one issues, so one-burst commands flow at one per cycle.

Read-ID table and R path (``vtm_rd_resp``)
   AXI_RD_IDS records in flops indexed by RID (a register file, no search), plus per ID the
   running lane-0 element (+L per beat), a first-beat flag, an error flag and the free flag. R
   enters a ``vtm_skid`` (RREADY from a flop). The head beat reads its record by RID (16:1 mux):
   lane j is valid unless (first beat and j < first lane) or (RLAST and j > last lane). Tile beats
   go to the output register (``rd_tb_valid_o[engine]``, beat, data); the tile buffers never stall.
   Descriptor beats get ``beat`` = word index of lane 0 / L and ``last`` on the descriptor's last
   beat, and enter a two-entry ``vtm_skid``; while it is full a descriptor beat at the head waits,
   which holds every later R beat and, once the R skid is full, RREADY low: nothing is dropped
   and tile beats behind it wait too (the job manager of this release takes every beat, so this
   never happens there). RLAST frees the ID. SLVERR/DECERR (RRESP[1]) set the beat's ``err``; at
   RLAST of a tile burst with any failing beat one ``vtm_rd_err_t`` pulse carries the context and
   ARADDR. A beat whose RID has no burst in flight is consumed and dropped (the checker flags it).
   No per-ring count of reads in flight is kept: the job manager needs none, because a tile's
   vectors retire only after all of its reads have returned (errors included) and its own
   descriptor-fetch state tracks descriptor reads.

Latency and throughput
   Command to ARVALID 2 cycles; R beat to the tile buffer or descriptor output 2 cycles. One AR
   and one R beat per cycle. For a 4x4 job each tile reads 64 bytes of H and a 64-byte y run,
   about 4.5 beats per burst at random alignment; 16 bursts in flight cover 72 beats, more than
   the 40 cycles of memory latency at one beat per cycle, so the R channel, not the ID count,
   limits the rate.

Checked
   Verilator -Wall and slang lint and Yosys elaboration at both configurations. Unit tests
   ``tb_rddma_random``, ``_axi``, ``_err``, ``_bp``, ``_reset`` and the ``_dw64`` of each
   (:doc:`../testplan`). Earlier, before those tests, a throwaway harness (not in the project)
   with a random AXI subordinate (random ARREADY, 5 to 65 cycles of
   latency, random interleaving of the bursts in flight, SLVERR on an address window, random
   descriptor back-pressure) ran 3,000 random fetches (1 to 1,024 words, starts near 4 KB
   boundaries, both destinations) at AXI_DW 128 (NUM_QR 2) and 64 (NUM_QR 1) with the checker
   bound: every word arrived once at the right slot element and lane, every flag and error pulse
   as expected, no assertion. With 40 cycles of fixed latency and 64-byte fetches it kept the R
   channel 99.5% busy.
