vtm_tile_buf (Tile buffer)
==========================

RTL folder: ``rtl/tilebuf``. This page gives the unit's contract.

Function
   Per QR engine, SLOTS tile slots that collect the beats of a tile in any order, then feed a
   TILE_H tile to the QR engine one complex sample per cycle in the input schedule of the thesis,
   Appendix C, Table C.1, and a TILE_Y tile to the engine's rotation replay one whole y vector
   per transfer.

Interfaces (names fixed)
   - ``jm_tb_cmd_valid_i``, ``jm_tb_cmd_ready_o``, ``jm_tb_cmd_i`` (``vtm_tile_cmd_t``): tile
     commands; ``slot`` names any free slot (the job manager picks the lowest free one).
   - ``rd_tb_valid_i``, ``rd_tb_beat_i`` (``vtm_tb_beat_t``), ``rd_tb_data_i`` [AXI_DW-1:0]: beats,
     accepted in every cycle.
   - ``tb_jm_slot_free_o`` and ``tb_jm_slot_free_slot_o`` [TB_SLOT_W]: pulse with the index of a
     released slot, at most one per cycle.
   - ``tb_qr_valid_o``, ``tb_qr_ready_i``, ``tb_qr_data_o`` (``vtm_qr_in_t``): one complex sample
     per transfer (TILE_H tiles).
   - ``tb_rep_valid_o``, ``tb_rep_ready_i``, ``tb_rep_data_o`` (``vtm_rep_in_t``): one y vector
     per transfer (TILE_Y tiles), y[i] = 0 for i >= NR.

Contract
   - Slot layout in complex elements: H row-major at 0, y vector j at TB_Y_OFFSET + j * NR; a
     TILE_Y tile has only y (``elems`` = nvec * NR), nothing at 0 .. TB_Y_OFFSET-1.
   - The slots are kept in rows of L = AXI_DW / 32 complex elements (one per lane), in 1R1W RAMs
     with a bit write mask (``vtm_ram_1r1w_wm``): the even rows of all slots in one RAM, the odd
     rows in another, and a copy of the two for each read path, so a beat, aligned or not,
     writes each RAM at most once (one masked row) and the write and the two read paths never
     share a port.
   - A slot is complete when the command's ``elems`` elements are written. A TILE_H tile is read
     out as H row i followed by element i of each y vector, for i = 0 .. NR-1; a TILE_Y tile as
     its y vectors 0 .. nvec-1; both carry the tile's read error flag.
   - Tiles of one kind leave in command order. A TILE_Y tile starts only after every older
     TILE_H tile has started (it may start while such a tile still streams); a TILE_H tile may
     start while older TILE_Y tiles wait at the replay for their group's record. Without the
     second freedom the next group's H would wait behind the previous group's TILE_Y tiles, and
     those wait about 175 cycles for their record (the QR engine's latency), one group per
     engine every 175 cycles.
   - Filling one slot never blocks draining another; the two read paths never read the same
     slot.

Microarchitecture
-----------------

Files: ``rtl/tilebuf/vtm_tile_buf.sv`` (top, row RAMs, QR read stage, output queue),
``vtm_tb_beat_wr.sv`` (write side), ``vtm_tb_slot_ctrl.sv`` (commands, slot state, order queues,
free reports), ``vtm_tb_rd_sched.sv`` (QR read schedule), ``vtm_tb_rep_rd.sv`` (replay read
path); file list ``rtl/tilebuf/tilebuf.f``. Parameters AXI_DW (64 or 128) and SLOTS
(2 .. TB_SLOTS_MAX, default 12, the macro cell's, so that ``make syn-unit`` measures that
configuration), checked at elaboration. Assertions: ``dv/checkers/vtm_tile_buf_chk.sv`` (bound
into every instance).

Banking and RAMs
   L = AXI_DW / 32 complex lanes per beat. Element e of a slot lives in row e / L, lane e mod L
   (the high and low bits of the element index); a slot has TB_SLOT_ELEMS / L rows (8 at
   128 bits, 16 at 64 bits). Row r of slot s is word {s, r / 2} of the row RAM of parity r mod 2
   (``vtm_ram_1r1w_wm``, L x 32 bits wide, 2^(log2(SLOTS) + log2(rows) - 1) words: 64 at
   SLOTS = 12 and 128 bits, 128 at SLOTS = 14 and 64 bits; the words of slot indices at and
   above SLOTS are never named by a command, and they keep every access before reset inside the
   RAM). The L lanes of a beat carry L consecutive elements ``elem_lane0 + j`` (modulo
   2^TB_ELEM_W); they fall into row ``elem_lane0[hi]`` (the lanes b >= ``elem_lane0[lo]``) and
   the next row (b < ``elem_lane0[lo]``), one even and one odd, so each row RAM takes one write
   per beat whose mask holds the lanes of its row (lanes without ``lane_valid`` are masked off).
   Each read path has its own copy of the two RAMs (the QR copy and the replay copy, written
   together), so the QR read, the replay read and the write never meet at a port; four RAMs per
   tile buffer. In the layout flow each is a fakeregfile_64x64 pair (128 bits, 64 words) at
   the macro-cell parameters: 8 macros; at the test chip's (14 slots, 64 bits) one
   fakeregfile_128x64 each: 4 macros. Why not a RAM per bank (lane) across the slots: at
   SLOTS = 12 and 128 bits a bank holds 12 x 8 words of 32 bits, 3,072 bits, at or below the
   flow's 4,096-bit limit, so the layout flow keeps it in flops (``syn/ram``); a beat writes
   the L banks at up to two different rows, so banks cannot be joined into a wider RAM without
   a write mask.

Write side (``vtm_tb_beat_wr``)
   The beat is registered (valid reset, payload with an enable). In the next cycle bank (lane
   of the row) b takes beat lane (b - elem_lane0) mod L at row ``elem_lane0[hi] + (b <
   elem_lane0[lo])``: one L:1 mux and a 3-bit increment before the RAM; the row RAM of each
   parity takes the row of that parity among the last lane's (always ``elem_lane0[hi]``) and
   lane 0's, and the lanes of that row in its mask. The same cycle reports the slot, the number
   of valid lanes and the beat's error flag to the slot state.

Slot state (``vtm_tb_slot_ctrl``)
   Per slot: command held flag, header and element count (registers loaded by the command), fill
   count (reset, cleared at release, plus the valid lanes of every beat of the slot) and the error
   flag (OR of the beats' ``err``). A command is taken when its own slot holds no command
   (``jm_tb_cmd_ready_o`` = not held[cmd.slot]); beats of a slot may arrive before, with or after
   its command, because the fill count does not depend on it. The slot is complete when the
   command is held and the fill count equals ``elems``; the count and the RAM write happen at the
   same clock edge, so a complete slot never has a write pending. Two queues (``vtm_fifo``,
   SLOTS entries each) keep the TILE_H and the TILE_Y slots in command order; each head is the
   next slot its read path starts, popped when the path starts it. The order between the kinds:
   a register of the TILE_H slots queued and not yet started; a TILE_Y command copies it into its
   slot's dependency set, and each TILE_H start clears its bit in every set; the TILE_Y head is
   complete for the replay path only when its set is empty.

Read schedule (``vtm_tb_rd_sched``)
   When the TILE_H queue head is complete and the QR path is idle the schedule loads its sizes
   (NT, NR, nvec), pops the head and walks the tile with counters (row i, column j or y vector k)
   and accumulated element pointers, no multiply: the H pointer steps by one through the
   row-major H (element i*NT + j), the y pointer starts at TB_Y_OFFSET + i for row i and steps
   by NR per vector (element TB_Y_OFFSET + k*NR + i). The order is H[i][0..NT-1],
   y_0[i] .. y_{nvec-1}[i] for i = 0 .. NR-1, the input schedule of the thesis, Appendix C,
   Table C.1, for every NR x NT and 1 to 4 y vectors. ``first`` marks H[0][0], ``last`` marks
   y_{nvec-1}[NR-1]. A tile of E = NR*NT + nvec*NR elements occupies E + 1 cycles of the read
   port (33 for 4x4 with four y, inside the engine's 39-cycle admission interval).

Replay read path (``vtm_tb_rep_rd``)
   When the TILE_Y queue head is complete (and every older TILE_H tile has started) and the path is
   idle, it loads NR and nvec and reads the y vectors in order. Vector k holds the NR consecutive
   elements from b = TB_Y_OFFSET + k*NR, which lie in NR different banks when NR <= L: lane j is
   read at the row of the element of its lane among b .. b+L-1 (``b[hi] + (j < b[lo])``, as on the
   write side), which is one of two consecutive rows, so both row RAMs of the replay copy are read
   in one cycle (one when b is aligned) and lane j takes its row's RAM; element i comes from lane (b
   + i) mod L. With L = 2 (64-bit bus) and NR > 2 a vector takes two read cycles (L elements each,
   the first cycle's held in an assembly register). Elements at and above NR are zero. Vectors go
   into a two-entry output queue (a read issues only when the queue count plus the vector in the
   read stage is below two), so vectors flow at one per cycle (L = 4) when the replay takes them.
   ``tb_rep_data_o.hdr`` and ``err`` come from the slot registers.

Read stage and output
   One row is read per cycle from the QR copy (the element's row parity selects the RAM, {slot,
   row / 2} the word). The read data, selected by the registered parity and lane, and the
   first/last flags go into a
   three-entry ``vtm_fifo``; a read issues only when the queue count plus the read in flight is
   below three, so the queue never refuses a push and elements flow one per cycle while the QR
   engine takes one per cycle. ``tb_qr_data_o.hdr`` and ``err`` come from the slot registers of
   the head element's slot, which hold until the slot is released, so the whole payload is stable
   while ``tb_qr_valid_o`` waits for ``tb_qr_ready_i``.

Release and free report
   The transfer of a TILE_H tile's last element or of a TILE_Y tile's last vector releases its
   slot (held flag, fill count and error flag cleared). The two paths may release a slot each in
   one cycle; a released slot waits in a pending set until reported, lowest index first, one
   report (``tb_jm_slot_free_o`` with ``tb_jm_slot_free_slot_o``) per cycle, registered: one cycle
   after the release when nothing else waits, two for the second of two releases in one cycle.
   The job manager keeps a free bit per slot and sets it from the report, so slots released out of
   command order (a TILE_H slot before an older TILE_Y slot) are reused by index. A slot never
   takes a beat between its completion and its release (asserted by the checker).

Latency
   From the cycle a slot's last beat is presented to the cycle ``tb_qr_valid_o`` rises with the
   tile's first element: 6 cycles when the slot is at its queue head and the QR path is idle
   (beat register; write register; RAM write and fill count; schedule start; read issue; RAM
   read into the output queue); the same 6 cycles to ``tb_rep_valid_o`` of a TILE_Y tile's
   first vector when the replay path is idle. Last element or vector taken to free report: 1
   cycle. The write register puts the RAMs' write enable, mask, address and data on flops (shared
   by the two RAM copies of a parity), and the fill report goes through it with them, so a slot is complete only once its last elements are in the RAMs. Without it the
   write enable and mask came from the beat register through the slot and parity decode and
   fanned out to 64 macro pins per lane, and ``make synth`` (unplaced, before any buffering)
   timed that path at -1,071.7 ps at the slow corner.

Slots per configuration
   vtm_top sets SLOTS (:doc:`../performance`, section on the replay path); TB_SLOTS_MAX is 16,
   so the slot fields are 4 bits. A TILE_Y tile holds its slot from its command until its last
   vector has gone to the replay, and its first vector waits for its group's record (about 175
   cycles after the TILE_H tile entered the QR engine). Macro-cell: 12. The estimate there gives
   about 10 slots per engine for the throughput target (one group of 12 every 60 cycles per
   engine), and scaling the rate measured with 8 slots (one group per 78 cycles per engine) to
   60 cycles gives 10.4; 12 leaves about 15 % margin. Test chip: 14. Its one lane takes a group
   of 12 every 48 cycles (K up to 4); the same scaling gives 13, and the 64-bit bus makes each
   fetch longer. Both values are design estimates; neither configuration has been measured at
   its new depth at the top level.

Checker (``dv/checkers/vtm_tile_buf_chk.sv``)
   ``vtm_hs_chk`` on the command, QR and replay interfaces; commands for a built slot that is
   neither held nor waiting for its free report, with legal sizes and the element count of
   their kind; beats with at least one lane and none above the bus width; a shadow of the slot
   state built from the ports (no beat into a complete or draining slot, no slot over-filled;
   a QR tile's last element releases the oldest TILE_H slot, a replay tile's last vector the
   oldest TILE_Y slot; every free report names a released, unreported slot); only TILE_H
   elements on the QR port; replay vectors in order 0 .. nvec-1, ``last`` on the final one,
   TILE_Y header, zero above NR; bank (a slot's lane) write selects one-hot or zero across
   slots, QR bank read select one-hot or zero, no bank written and read in one cycle, the
   replay path's banks never those of a QR read or a write; the beat's lanes split between the
   two row RAMs without overlap, no row RAM reads the word it writes in the cycle; the output and
   order queues never refuse an entry; output framing (``first`` after ``last``) and known
   flags. The row RAMs carry ``vtm_ram_1r1w_wm_chk`` (addresses in range, known mask, known data
   in the masked bits).

What was run
   Verilator -Wall and slang (the Makefile's flags) with ``vtm_tile_buf`` as the top, and the
   Yosys elaboration of the Makefile (no latch, loop, undriven or multiply driven net): clean.
   Verible format check on every file of the unit. Unit tests at the wrappers' values, SLOTS =
   12 with AXI_DW = 128 and SLOTS = 14 with AXI_DW = 64 (4-bit slot fields, every slot used):
   ``make run-tb_tilebuf``, ``run-tb_tilebuf_perf``, ``run-tb_tilebuf_reset`` and their
   ``_dw64`` forms pass, and so do ``run-tb_tilebuf_y``, ``run-tb_tilebuf_y_reset`` and their
   ``_dw64`` forms, whose scoreboard checks the order of the Contract above (each kind in
   command order, no TILE_Y tile before an older TILE_H tile has started). With a planted bug
   (a TILE_H slot started before it is complete, in a copy of ``vtm_tb_slot_ctrl``)
   ``run-tb_tilebuf`` fails at cycle 21 on the checker's bank-conflict assertion.
   With a planted bug at SLOTS = 12 (the command's slot compared on its low three bits only,
   in a copy of ``vtm_tb_slot_ctrl``) ``run-tb_tilebuf`` fails: its cycle watchdog reports no
   progress for 2,000 cycles in every phase.
   On the row-RAM design (this page): the ten tests above (``make run-tb_tilebuf``,
   ``run-tb_tilebuf_perf``, ``run-tb_tilebuf_reset``, ``run-tb_tilebuf_y``,
   ``run-tb_tilebuf_y_reset`` and their ``_dw64`` forms) pass; ``tb_tilebuf_perf`` measures a
   latency of 5 cycles and a 4 x 4 interval of 33 cycles (E + 1) at both bus widths, as before.
   ``make run-common_ram_1r1w_wm_d48`` and ``_d7`` (the new RAM cell against a per-bit model,
   random masks, reads in the cycle of a write) pass. Planted faults (``make mutant-<id>``,
   rows of ``dv/mutants/vtm_mutants.tsv``, each in a copy of the tree in the build folder):
   ``tb04`` (the lanes that wrap into the next row written at the first row's word) fails
   ``tb_tilebuf``, ``tb05`` (all replay lanes taken from lane 0's row RAM) fails
   ``tb_tilebuf_y``, ``cm07`` (the RAM cell's write mask ignored) fails
   ``common_ram_1r1w_wm_d48``. Top level, macro cell (the simulator of ``dv/mk/dv_top.mk``
   built for the macro configuration, each test run as its ``make run-<test>`` target runs it,
   fixed seed): ``top_replay_random`` (76 jobs, 7,427 vectors compared), ``top_unaligned``,
   ``top_random_jobs``, ``top_e2e_4x4_qam64``, ``top_replay_abort``, ``top_replay_store_full``,
   ``top_replay_rd_err`` and ``top_errors`` pass. The test-chip configuration was not built or
   run at the top on this design; no QR unit test uses the tile buffer (``tb_qr`` drives the
   engine directly).

RAM cell ``vtm_ram_1r1w_wm`` (``rtl/common``)
   1R1W RAM with a bit write mask: a write changes only the bits whose ``wmask_i`` bit is high;
   a read in the cycle of a write to its address returns the old word; read latency one cycle,
   the read data held until the next read; no reset. Its layout-flow view
   (``syn/ram/vtm_ram_1r1w_wm.sv``) maps an array over 4,096 bits to the platform's
   register-file macros, with the mask on the macros' per-bit ``wmask_in``; smaller arrays stay
   in flops. ``vtm_ram_1r1w`` is this cell with its parameter MASKED = 0 and the mask tied high,
   in both views (the whole word written, every ``wmask_in`` bit high). ``make syn-unit
   UNIT=vtm_tile_buf SYN_UNIT_HIER=1`` and ``UNIT=vtm_rz_dist SYN_UNIT_HIER=1`` gave the same
   cells per submodule, macros and slacks with this form of the two cells as with the two
   separate cells before it (19,525 cells and 8 macros; 35,208 cells and 36 macros, with
   ``vtm_fifo_ram``'s RAM enables free of the reset); only the kept RAM modules' names changed.
   Checker
   ``dv/common/vtm_ram_1r1w_wm_chk.sv`` (bound into every instance): addresses inside the RAM,
   a known mask, known data in the masked bits. Test: ``make run-common_ram_1r1w_wm_d48``,
   ``run-common_ram_1r1w_wm_d7``.

Area
   ``make syn-unit UNIT=vtm_tile_buf SYN_UNIT_HIER=1`` (synthesis and floorplan, 2 ns, default
   parameters: SLOTS = 12, AXI_DW = 128, the macro cell's). Cells per submodule from the flow's
   report (``synth_stat.txt``); the total after the floorplan from the timing report. Budget:
   25,000 cells plus RAM macros.

   ============================= =========== ==========
   submodule                     single-port row RAMs
                                 banks       (this page)
   ============================= =========== ==========
   ``vtm_tb_slot_ctrl``          7,826       7,594
   ``vtm_tb_rep_rd``             2,517       2,516
   ``vtm_tb_beat_wr``            1,204       1,300
   ``vtm_tile_buf`` itself (with 78,101      7,772
   the read schedule, output
   queue, header multiplexers)
   RAM wrappers                  in the top  4 x 2 macros
   total (synthesis report)      89,648      19,190
   total after the floorplan     90,007      19,525
   RAM macros                    0           8 (fakeregfile_64x64)
   WC setup slack (ps)           +486.0      +84.7
   BC setup slack (ps)           +651.2      +679.4
   ============================= =========== ==========

   Both columns measured by the same target: "single-port banks" on the RTL before this change
   (with SLOTS = 12 set as the default in a copy; its 48 ``vtm_ram_1p`` banks of 256 bits stay
   in flops and, below the flow's keep size, are counted in the top), "row RAMs" on this design.
   The top-level synthesis (``make synth``, :doc:`../synthesis`) counted 89,742 cells per
   instance before. The worst WC setup path of the row-RAM design: the beat register's slot
   field to a row RAM's write enable (depth 7, the macro's enable setup). An earlier form of the
   design gated the RAM enables with ``rst_ni``, which put the reset port on every macro enable
   and write-mask pin (WC setup -1,165.6 ps); the RAMs now have a word for every slot index
   instead. The RAM macros are outside the cell count: eight fakeregfile_64x64 per tile buffer
   (two instances in the macro cell) hold 4 x 64 words of 128 bits, twice the 12,288 bits of
   the slots (one copy per read path, and 16 slot indices' words for 12 slots).
