vtm_wr_dma (Write DMA)
======================

RTL folder: ``rtl/wrdma``. This page gives the unit's contract.

Function
   Writes the LLR bytes of the released vectors and the status words, and reports write
   completions to the job manager.

Interfaces
   - ``vtm_wr_vec_t`` from the output reorder (valid/ready).
   - ``vtm_status_wr_t`` from the job manager (valid/ready); ``vtm_status_ack_t`` and
     ``vtm_retire_t`` to it (pulses).
   - ``vtm_ctx_mask_t`` kill mask (level).
   - AXI4 AW, W and B channels of the top level; AWCACHE and AWPROT from AXI_ATTR.

Contract
   - Packs consecutive vectors of the same context with contiguous LLR addresses into beats and
     bursts of up to 16 beats, never across 4 KB, WSTRB on partial beats; closes a burst when the
     next vector is of another context or not contiguous, when the burst is full or reaches the
     end of a 4 KB page, after a job's last vector or a status write, and after IDLE_CLOSE (16)
     cycles without an item.
   - Up to 8 bursts outstanding, one AWID each; W data after or with its AW; W beats in AW order.
   - Each burst records how many vectors' last byte it carries and reports them in one
     ``vtm_retire_t`` on its B response, with ``err`` for SLVERR or DECERR.
   - Killed vectors are not written and are reported in ``vtm_retire_t`` without a write.
   - A status write is a single 4-byte write in a burst of its own, answered by
     ``vtm_status_ack_t`` on its B response.

Microarchitecture
-----------------

Files: ``rtl/wrdma/vtm_wr_dma.sv`` (top, W buffer RAM), ``vtm_wr_align.sv`` (input, kill
filter, byte rotator), ``vtm_wr_pack.sv`` (beat packer, burst former), ``vtm_wr_burst_tab.sv``
(burst table, AW/W issue, B, retire), ``vtm_wr_pkg.sv`` (item and burst record); file list
``rtl/wrdma/wrdma.f``. Parameter AXI_DW (64 or 128, checked at elaboration). Assertions:
``dv/checkers/vtm_wr_dma_chk.sv``, bound by ``vtm_wr_dma_bind.sv``.

Ports
   - ``clk_i``, ``rst_ni`` (in): core clock, asynchronous active-low reset
   - ``regs_wr_awcache_i[3:0]`` (in): AWCACHE from AXI_ATTR (sampled with each burst)
   - ``regs_wr_awprot_i[2:0]`` (in): AWPROT from AXI_ATTR (sampled with each burst)
   - ``kill_mask_i`` (in): ``vtm_ctx_mask_t`` (level)
   - ``rob_wr_valid_i`` (in): vector valid (sequence order)
   - ``rob_wr_ready_o`` (out): vector ready (from a flop)
   - ``rob_wr_vec_i`` (in): ``vtm_wr_vec_t``
   - ``jm_wr_status_valid_i`` (in): status write valid
   - ``jm_wr_status_ready_o`` (out): status write ready (from a flop)
   - ``jm_wr_status_i`` (in): ``vtm_status_wr_t``
   - ``wr_jm_retire_valid_o`` (out): retire pulse
   - ``wr_jm_retire_o`` (out): ``vtm_retire_t`` {ctx, nvec (may be 0: a burst that holds no
     vector's last byte), addr (AWADDR of the burst, valid with err), err}
   - ``wr_jm_status_ack_valid_o`` (out): status acknowledge pulse
   - ``wr_jm_status_ack_o`` (out): ``vtm_status_ack_t`` {ring, err}
   - ``m_axi_aw*`` (both): awid[3], awaddr[40], awlen[8], awsize[3], awburst[2], awcache[4],
     awprot[3], awvalid (out), awready (in)
   - ``m_axi_w*`` (both): wdata[AXI_DW], wstrb[AXI_DW/8], wlast, wvalid (out), wready (in)
   - ``m_axi_b*`` (both): bid[3], bresp[2], bvalid (in), bready (out)

Input and alignment (``vtm_wr_align``)
   Vectors and status requests enter ``vtm_skid`` buffers; a waiting status request goes first.
   A vector with ``tag.killed`` or its context's kill-mask bit set is not written: it becomes a
   one-vector retire request. Every other item (vector: llr_bytes bytes at llr_addr; status:
   4 bytes at addr) is rotated into a span of whole beats by the address low bits
   (byte b to byte ``addr mod (AXI_DW/8) + b``: a barrel shifter of log2(AXI_DW/8) stages, no
   divide) with a byte mask, and marked contiguous when it starts at the byte after the previous
   written vector of the same context. The span is 3 beats at 128 bits (start offset up to 15
   plus 32 bytes) and 5 at 64 bits.

Packer (``vtm_wr_pack``)
   The item register shifts down one beat per walked beat. The first beat of a contiguous item
   merges (per-byte mux by the mask) with the partial beat left by the previous item; the last
   beat of an item that ends inside a beat stays behind as the new partial beat. Every other beat
   is written into the W buffer (``vtm_ram_1r1w``, 32 beats of data and strobes: one 16-beat
   burst draining while the next is packed). Beats of one context at consecutive addresses form
   the open burst; each beat carries the number of vectors whose last byte it holds, summed into
   the burst's ``nvec`` (a vector split across a burst boundary counts in the later burst). The
   burst closes, and its record {AWADDR, AWLEN, ctx, ring, status, nvec} goes to the burst table,
   when it reaches 16 beats, when its last beat is the last beat of a 4 KB page, after a job's
   last vector (``tag.job_last``) or a status write, when the next item is not contiguous (one
   extra cycle flushes the open burst with its partial beat), or after IDLE_CLOSE = 16 cycles
   without an item. A job's last vector closes its burst at once, so the single-vector job does
   not wait for the idle close; the idle close only ends the bursts of a stream that stopped (an
   aborted job whose later vectors never come). 16 cycles is above the usual gap between the
   vectors of one job at the target rate (about 10 cycles for four lanes of one vector per 10
   cycles), so steady-state bursts stay full. A cycle walks at most one beat: an item takes
   max(1, beats completed) cycles, 1.5 on average for 24-byte vectors on the 128-bit bus.

Burst table (``vtm_wr_burst_tab``)
   AXI_WR_IDS entries in a circular table; the entry index is the AWID, so an ID is reused only
   after its burst has retired. Pointers walk the table in order: closed (tail), AW issued, AW
   accepted, W sent, retired (head). AW goes out through a ``vtm_skid``. W beats of a burst are
   read from the W buffer only after its AW handshake (so data never leads its address) into a
   three-entry ``vtm_fifo`` (registered outputs) under a credit of entries plus the read in flight
   below three, which sustains one beat per cycle across the RAM's one-cycle read; WLAST comes
   from the burst's AWLEN. BREADY is high out of reset: B marks its entry done with its error.
   LLR bursts retire in table order, so all bursts holding bytes of a vector are answered before it
   retires (``vtm_retire_t``). A status burst gives ``vtm_status_ack_t`` in the cycle after its own
   B, without waiting for older entries (its job's LLR bursts all retired before the status write
   was requested); the entry still leaves the table in order, so its ID is not reused early.
   Killed-vector retires share the retire port with the LLR bursts and alternate with them when
   both wait.

Latency and throughput
   Vector handshake to the close of its burst 2 cycles (job's last vector); close to AWVALID 2,
   AW handshake to WVALID 3; B to retire 1 cycle when its entry is the oldest (status bursts
   count: an LLR burst whose B came first waits for the B of an older status write), B to
   status acknowledge 1 cycle. Measured with the
   harness below: a 4,096-vector job of 24-byte vectors offered at 0.4 vectors per cycle, with
   AWREADY and WREADY high and 40 cycles of B latency, kept the input at 0.398 vectors per cycle
   with 383 of its 385 bursts 16 beats long and the W channel 59.7% busy.

Checked
   Verilator -Wall and slang lint and Yosys elaboration at both configurations. Unit tests
   ``tb_wrdma_*`` (:doc:`../testplan`). Earlier, before those tests, a throwaway
   harness (not in the project) with a random subordinate (random AWREADY and WREADY, B after 2 to
   60 cycles in random order across IDs, SLVERR on an address window) ran 10,614 random items at
   AXI_DW 128 and 64 (two interleaved jobs, every NT x m byte count, starts at any byte and near
   4 KB boundaries, random gaps up to 40 cycles, killed vectors by tag and by mask, status writes)
   with the checker bound and compared memory byte for byte (no byte missing, wrong or stray),
   per-context retire counts, error flags and acknowledges: no mismatch, no assertion.
