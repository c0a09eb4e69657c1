vtm_tile_buf (Tile buffer)
==========================

RTL folder: ``rtl/tilebuf``. This page gives the unit's contract.

Function
   Per QR engine, two tile slots (ping-pong) that collect the beats of a tile in any order and
   then feed the QR engine one complex sample per cycle in the input schedule of the thesis,
   Appendix C, Table C.1.

Interfaces (names fixed)
   - ``jm_tb_cmd_valid_i``, ``jm_tb_cmd_ready_o``, ``jm_tb_cmd_i`` (``vtm_tile_cmd_t``): tile
     commands in slot order.
   - ``rd_tb_valid_i``, ``rd_tb_beat_i`` (``vtm_tb_beat_t``), ``rd_tb_data_i`` [AXI_DW-1:0]: beats,
     accepted in every cycle.
   - ``tb_jm_slot_free_o``: pulse, a slot has drained into the QR engine.
   - ``tb_qr_valid_o``, ``tb_qr_ready_i``, ``tb_qr_data_o`` (``vtm_qr_in_t``): one complex sample
     per transfer.
   - The y port to the rotation replay is added with the replay.

Contract
   - Slot layout in complex elements: H row-major at 0, y vector j at TB_Y_OFFSET + j * NR.
   - Single-port RAM banks (``vtm_ram_1p``), one bank per complex element of a beat, so a beat,
     aligned or not, writes each bank at most once; no write mask.
   - A slot is complete when the command's ``elems`` elements are written; it is then read out as
     H row i followed by element i of each y vector, for i = 0 .. NR-1, carrying the tile's read
     error flag.
   - Filling one slot never blocks draining the other.

Microarchitecture
-----------------

Files: ``rtl/tilebuf/vtm_tile_buf.sv`` (top, RAM banks, read stage, output queue),
``vtm_tb_beat_wr.sv`` (write side), ``vtm_tb_slot_ctrl.sv`` (commands and slot state),
``vtm_tb_rd_sched.sv`` (read schedule); file list ``rtl/tilebuf/tilebuf.f``. Parameter AXI_DW
(64 or 128, checked at elaboration). Assertions: ``dv/checkers/vtm_tile_buf_chk.sv`` (bound into
every instance).

Banking
   L = AXI_DW / 32 complex lanes per beat. Each slot has L banks (``vtm_ram_1p``, 32 bits wide,
   TB_SLOT_ELEMS / L deep: 8 words at 128 bits, 16 at 64 bits), so the block has 2 L
   single-port RAMs. Element e of a slot lives in bank e mod L at address e / L (the low and high
   bits of the element index). The L lanes of a beat carry L consecutive elements
   ``elem_lane0 + j`` (modulo 2^TB_ELEM_W), which fall into L different banks whatever the
   alignment; lanes without ``lane_valid`` write nothing. No write mask is needed.

Write side (``vtm_tb_beat_wr``)
   The beat is registered (valid reset, payload with an enable). In the next cycle bank b takes
   lane (b - elem_lane0) mod L at address ``elem_lane0[hi] + (b < elem_lane0[lo])``: one L:1 mux
   and a 3-bit increment before the RAM. The same cycle reports the slot, the number of valid
   lanes and the beat's error flag to the slot state.

Slot state (``vtm_tb_slot_ctrl``)
   Per slot: command held flag, header and element count (registers loaded by the command), fill
   count (reset, cleared at release, plus the valid lanes of every beat of the slot) and the error
   flag (OR of the beats' ``err``). A command is taken when its own slot holds no command
   (``jm_tb_cmd_ready_o`` = not held[cmd.slot]); beats of a slot may arrive before, with or after
   its command, because the fill count does not depend on it. The slot is complete when the
   command is held and the fill count equals ``elems``; the count and the RAM write happen at the
   same clock edge, so a complete slot never has a write pending. A two-entry queue
   (``vtm_fifo``) keeps the slots in command order; its head is the next slot to drain.

Read schedule (``vtm_tb_rd_sched``)
   When the queue head is complete the schedule loads its sizes (NT, NR, nvec) and walks the tile
   with counters (row i, column j or y vector k) and accumulated element pointers, no multiply:
   the H pointer steps by one through the row-major H (element i*NT + j), the y pointer starts
   at TB_Y_OFFSET + i for row i and steps by NR per vector (element TB_Y_OFFSET + k*NR + i).
   The order is H[i][0..NT-1], y_0[i] .. y_{nvec-1}[i] for i = 0 .. NR-1, the input schedule of
   the thesis, Appendix C, Table C.1, for every NR x NT and 1 to 4 y vectors. ``first`` marks
   H[0][0], ``last`` marks y_{nvec-1}[NR-1]. The queue head is popped with the last read, so the
   next complete slot starts at once: a tile of E = NR*NT + nvec*NR elements occupies E + 1
   cycles of the read port (E + 1 = 33 for 4x4 with four y, inside the 40-cycle interval).

Read stage and output
   One bank is read per cycle (the element's low bits select the bank, the slot bit the RAM).
   The read data, selected by the registered slot and bank, and the first/last flags go into a
   three-entry ``vtm_fifo``; a read issues only when the queue count plus the read in flight is
   below three, so the queue never refuses a push and elements flow one per cycle while the QR
   engine takes one per cycle. ``tb_qr_data_o.hdr`` and ``err`` come from the slot registers of
   the head element's slot, which hold until the slot is released, so the whole payload is stable
   while ``tb_qr_valid_o`` waits for ``tb_qr_ready_i``.

Release and credit
   The transfer of a tile's last element releases its slot (held flag, fill count and error flag
   cleared) and raises ``tb_jm_slot_free_o`` for one cycle in the next cycle. A slot never takes
   a beat between its completion and its release: the job manager fetches into a slot only after
   its credit returned (asserted by the checker).

Latency
   From the cycle a slot's last beat is presented to the cycle ``tb_qr_valid_o`` rises with the
   tile's first element: 5 cycles when the slot is at the queue head and the read port is idle
   (beat register; bank write and fill count; schedule start; read issue; RAM read into the
   output queue). Last element taken to credit pulse: 1 cycle.

Not supported
   ``TILE_Y`` tiles (rotation replay) and the replay's y port are added with the rotation replay;
   the checker asserts that every command is a ``TILE_H`` tile whose ``elems`` equals
   NR*NT + nvec*NR.

Checker (``dv/checkers/vtm_tile_buf_chk.sv``)
   ``vtm_hs_chk`` on the command and QR interfaces; legal command sizes and element count; beats
   with at least one lane and none above the bus width; a shadow of the slot state built from the
   ports (no beat into a complete or draining slot, no slot over-filled, credit pulse one cycle
   after each tile's last element); bank write selects one-hot or zero across slots, bank read
   select one-hot or zero, no bank written and read in one cycle; the output and order queues
   never refuse an entry; output framing (``first`` after ``last``) and known flags.

What was run
   ``make lint-verilator`` and ``make elab`` with ``vtm_tile_buf`` as a top (clean), slang as in
   the Makefile, Verible format check on every file of the unit. A throwaway harness (not in the
   project) drove 400 random tiles (every NR x NT, 1 to 4 y vectors, H and y fetches at random lane
   alignments, beats shuffled across both slots, commands late, random error beats, random
   back-pressure) at AXI_DW 128 and 64 with the checker bound and compared every element, flag
   and header: no mismatch, no assertion. The unit test of the project is written from this page
   and the contract by another author.
