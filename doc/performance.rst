Performance
===========

Targets
-------

The customer's targets, as the requirements state them, for the macro-cell configuration. Each
target has the make target that measures it at the top level (the test's source is
``dv/tests/top/<test>.svh``; ``dv/mk/dv_top.mk`` and ``dv/mk/dv_top_perf.mk`` give the seeds).
The results below are from ``make test`` on a clean clone (each test's fixed seed, 40-cycle
memory model without back-pressure where the test says so). Unit-level measurements of the QR
engine and of the lane are in the next section.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Target (customer text)
     - Measured by
     - Result
   * - "With 4x4 64-QAM at K=10, the four lanes together take one vector every 2.5 cycles,
       sustained over a 4,096-vector job with 12 subcarriers per H, with read utilization below
       60% and write utilization below 75% against a 40-cycle memory model."
     - ``make run-top_throughput``
     - **not met** (seed 111): the lanes take the 4,096 vectors in 10,304 cycles from the first
       to the last, 2.516 cycles per vector (target 2.5); doorbell to interrupt 10,938 cycles
       (``make run-top_throughput`` on the RTL of ``c64ae1c``; the same in the ``.ci/run`` of
       ``81e5c54``).
       Read 1.335 beats per vector, 53.4 % at the target rate (49.8 % of the cycles measured):
       met. Write 1.500 beats per vector, 60.0 % at the target rate (56.0 % measured): met.
       Before the lane choice and
       the 128 reorder entries (below): 3.242 cycles per vector. What is left is the start of
       the job, traced ("Start of a job" below). The test fails (:doc:`known-issues`).
   * - "Each QR engine keeps its 40-cycle interval, with H-in to R-out latency within 200
       cycles."
     - ``make run-top_qr_interval``
     - met (seed 112, ``make run-top_qr_interval`` on the RTL of ``c64ae1c``), with a G = 12 job
       whose TILE_Y tiles run through the replay among ten G = 4 jobs: 180 tiles on the two
       engines, none kept waiting past the 40-cycle interval (a tile that its engine kept waiting
       was taken at most 40 cycles after the engine's previous tile); H-in to R-out at most 198
       cycles (target 200), 197 and 198 for the G = 12 job's TILE_H tiles with the replay
       running. No engine output waited for the distributor.
   * - "A single-vector job finishes within 700 cycles from doorbell to interrupt."
     - ``make run-top_latency``
     - met (seed 107, ``make run-top_latency`` on the RTL of ``c64ae1c``): worst 598 cycles, at
       4 x 4 256-QAM K = 16; no size above 700
   * - "Enabling trace and all counters costs no more than 1% of throughput."
     - ``make run-top_dbg_cost_g12`` (macro-cell, seed 129): the throughput target's job (4 x 4
       64-QAM K = 10, 4,096 vectors, G = 12, 40-cycle memory) with everything disabled and with
       the trace and every counter enabled; ``make run-top_dbg_cost`` (seed 126): the same on a
       G = 4 job
     - met (RTL of ``c64ae1c``): G = 12, doorbell to interrupt 10,949 cycles disabled and 10,928
       enabled (-0.192 %), lane intake from the first to the last vector 10,317 and 10,304
       cycles (-0.126 %); G = 4, doorbell to interrupt 21,068 and 21,052 cycles (-0.076 %);
       limit +1 %

When a result is recorded it is entered beside its target, in cycles of the core clock, with the
seed of the run; the targets themselves do not change.

Unit-level measurements
-----------------------

- QR engine, ``make run-tb_qr_perf`` (seed 205, engine alone, MOD_MAX 256-QAM, TEST PASSED):
  4 x 4 with four y vectors back to back, mean interval 40.00 cycles (target 40), latency from
  the first input element to the first output vector up to 199 cycles in that stream (target
  200); an isolated 4 x 4 tile with four y 178 cycles. 300 tiles of 4 x 4 with four y offered
  every 40 cycles are taken without lag, latency up to 199 cycles (RTL of ``ced925e``, with
  S4's operand register).
- Detection lane, ``make run-tb_lane_latency`` (seed 107, RTL of ``c64ae1c``, TEST PASSED):
  latency from the input FIFO pop to the lane output 145 cycles at 4 x 4 64-QAM K = 10 (target
  157), 201 cycles at 4 x 4 256-QAM K = 16 (target 211), 94 cycles at 4 x 4 64-QAM K = 4
  (target 103). ``make run-tb_lane_interval`` (seed 103) and ``make run-tb_lane_tc_interval``
  (seed 203) pass on the same RTL: every size streamed keeps one vector every max(K, 4) cycles
  over 31 vectors (4 x 4 64-QAM K = 10: 10.00 cycles; 4 x 4 256-QAM K = 16: 16.00), or the
  specification's worst-case interval for a DP-bound combination, within the tests' slack for
  the phase of the first and last output (the test chip's NT = 3 16-QAM K = 4: 4.03 cycles per
  vector against 4).

Throughput and latency budget
-----------------------------

The design budget for the macro-cell configuration, 4 x 4 64-QAM, K = 10, G = 12. "Need" is the
rate the throughput target implies (one vector every 2.5 cycles is 0.4 vectors per cycle);
"capacity designed" is what the units are designed to sustain. The rotation replay row is the
figure of the replay's contract (one y vector per 4 cycles per engine). With G at most 4 every
four vectors need a QR engine tile: the two engines (one 4 x 4 tile of four y every 40 cycles
each) then limit the block to 0.2 vectors per cycle, one vector every 5 cycles, for 4 x 4
sizes.

============================================  ======================  ========================
Where                                         Need                    Capacity designed
============================================  ======================  ========================
detection lanes                               0.4 vectors/cycle       4 x 1/10 vectors/cycle
QR engines                                    1 H per 30 cycles       2 x 1 H per 40 cycles
rotation replay (8 of every 12 y vectors)     0.27 y/cycle            2 x 1/4 y/cycle
R/z distributor                               0.4 vectors/cycle       1 vector/cycle
AXI read                                      1.33 beats/vector,      16 bursts in flight
                                              53 % of the R channel
AXI write                                     24 bytes/vector,        8 bursts in flight
                                              60 % of the W channel
============================================  ======================  ========================

The read figure counts, per vector, 16 bytes of y and 1/12 of a 64-byte H on a 128-bit bus:
(16 + 64/12) / 16 = 1.33 beats; at 0.4 vectors per cycle that is 53 % of the read data channel.
The write figure is 24 bytes per vector at 0.4 vectors per cycle, 9.6 bytes per cycle of 16:
60 %. Both targets (below 60 % and below 75 %) are met only by dense packing: H fetched once per
group, LLRs not padded to a beat, and full 16-beat bursts in steady state.

Replay path: design figures
---------------------------

For the macro-cell at the throughput target (4 x 4, G = 12, one vector every 2.5 cycles) a
group of 12 vectors (one TILE_H and two TILE_Y tiles) leaves every 30 cycles, so each of the two
engines takes one group, three tiles, every 60 cycles, and the dispatch one tile every 10
cycles. These are design estimates from the unit latencies; the measured figure is in the
targets table.

Dispatch
   A tile occupies the job manager's issue register 2 to 6 cycles plus one idle cycle (3 for a
   TILE_Y tile whose y vectors are contiguous, 4 for such a TILE_H tile), a ring's generator
   offers a tile every two cycles at most: one tile every 3 to 7 cycles, against one per 10.

Tile slots per engine
   A slot is held from the tile command to the tile's last element (TILE_H, to the QR engine) or
   vector (TILE_Y, to the replay). TILE_H: fetch (about 50 cycles: command, 40-cycle memory, beat
   path) plus 33 cycles of streaming, about 90 cycles. TILE_Y: its first vector waits for the
   group's record, which the QR engine gives with R, about 178 cycles after the TILE_H tile's
   first element entered it (``make run-tb_qr_perf``, isolated tile), plus 16 cycles for four
   vectors at the replay's rate: about 240 cycles for the first TILE_Y tile of a group and 250
   for the second. Per group and engine 90 + 240 + 250 = 580 slot-cycles every 60 cycles: about
   10 slots per engine. With 8 slots (TB_SLOTS_MAX was 8) ``make run-top_throughput`` measured
   3.257 cycles per vector, one group per 78 cycles per engine: 8 x 78 = 624 slot-cycles per
   group, 10.4 slots at 60 cycles. TB_SLOTS_MAX is now 16 (4-bit slot fields) and the
   macro-cell takes SLOTS = 12, about 15 % above that. The test chip's one lane (K up to 4, one
   vector every 4 cycles) needs one group of 12 every 48 cycles: 624 / 48 = 13 slots, and its
   64-bit bus lengthens each fetch, so SLOTS = 14 there (the smallest depth by this estimate;
   no test-chip throughput test exists). With G of 4 or less its QR engine (one tile per 39
   cycles) bounds it before the slots do. With SLOTS = 12 ``make run-top_throughput`` measured
   3.242 cycles per vector, against 3.244 to 3.257 with 8: the slots did not limit the rate;
   the reorder slots did ("Output reorder entries and the lane choice" below). The test chip's
   14 slots are not measured at all.

Record entries per engine
   An entry is held from the TILE_H tile's dispatch to the group's last vector at the
   distributor: fetch, the QR engine (about 178 cycles), the replay (129 cycles, the replay
   page) and the distributor's queues, about 400 cycles; at one group per 60 cycles about 7
   groups per engine: REC_DEPTH = 8 (the largest, a power of two) in both configurations.
   With 8 slots at most 6 entries of an engine were in use at one group per 78 cycles; scaled to
   one group per 60 cycles that is 7.8 of the 8, so the entries may bound the rate next once
   the slots do not (estimate; REC_DEPTH_MAX is 8).

Distributor queues
   A group's TILE_Y vectors leave its replay about 129 cycles after its record. The QR queue of
   six tiles per engine lets an engine's output stage free at once, so the next record leaves
   at the engine's pace; the replay queue of two tiles lets a replay finish a group while the
   distributor sends the other engine's group. Without them each engine would pass one group
   per record-to-replay-output time, and a TILE_Y tile would leave at one vector per 4 cycles.
   Four tiles covered the distributor's lag behind an engine (about 125 cycles) at the target
   rate (one group per 60 cycles per engine), but not at the engine's full rate (one tile per 39
   cycles): there the queue fills, the engine's admission window (five tiles) closes and a tile
   waits past its 40-cycle interval (``make run-top_qr_interval`` failed with 42 to 47 cycles
   for four tiles behind a G = 12 job, with the four-tile queue). The queue is now six tiles:
   two more tiles give the engine 58 to 78 cycles more, against 37 cycles that engine 0's
   output waited for the distributor in that run. Measured with six tiles,
   ``make run-top_qr_interval`` still fails (42 to 48 cycles for eight tiles), so this estimate
   does not explain the misses either: in the per-cycle trace of that run no engine output
   waited for the distributor at all, and the kept-waiting tiles waited for the engine's own
   admission rules. With the engine's admission rule changed (:doc:`units/vtm_qr_engine`,
   "Global controller"), ``make run-top_qr_interval`` passes.

Output reorder entries and the lane choice
   What held ``make run-top_throughput`` at 3.242 cycles per vector (seed 111, the design with
   64 reorder entries and the lowest-index lane choice), from a per-cycle trace of the
   distributor (source queues, order head, send, reorder and lane credits), the lane strobes
   and credit pulses and the reorder buffer's free pulses: of the 13,278 cycles from the first
   vector a lane took to the last, the distributor sent in 4,094, waited for a reorder slot in
   8,987, waited for a replay's vectors in 192 (most of them at the start of the job), for a
   lane credit in 4 and for a tile-order entry in 2. The QR engines, replays, tile slots and
   record entries were never what the distributor waited for. Two things made the reorder
   slots the limit:

   - A vector holds its slot from the distributor to its release, and at K = 10 the lanes, when
     they take one vector every 10 cycles, hold a vector about 186 cycles from the input FIFO
     pop to the output (the first vector of the job: 144 cycles; vectors of a stream: 189 from
     the pop to the reorder's release). From the distributor to the release that is about 190
     cycles plus the wait in the lane FIFO: 64 slots then allow one vector per 3 cycles at
     best, and the target rate (0.4 vectors per cycle) needs about 0.4 x 195 = 78 slots.
     REORDER_DEPTH is now 128 in the macro cell (REORDER_LIMIT 128).
   - The distributor sent each vector to the lowest-index lane with a credit. With every slot
     in use, each freed slot let one vector go; lane 0, which pops every 10 cycles, had its
     credit back first and took it, so runs of about ten consecutive sequence numbers queued in
     lane 0 while lanes 1 to 3 were idle, the release in sequence order advanced one vector
     per 10 cycles, and the runs repeated (trace: cycles 5,971 to 6,051 only lane 0 took
     vectors, its vectors released 189 cycles after their pop). The distributor now chooses,
     round robin, a lane that holds all its credits, else one that holds a credit
     (:doc:`units/vtm_rz_dist`, "Lane choice").

   A cycle model of this loop (four lanes of one vector per 10 cycles, latency as measured,
   in-order release, the credit delays of the RTL; estimate, not a measurement of the RTL)
   gives 3.19 cycles per vector for 64 slots with the lowest-index choice, 2.99 with the new
   choice, and 2.50 for 96 or 128 slots with either choice. Measured with both changes, ``make
   run-top_throughput``: 2.516 cycles per vector (10,302 cycles for 4,096 vectors).

Start of a job
   The lanes' rate in ``make run-top_throughput`` is measured from the first vector a lane
   takes. The four lanes at K = 10 take 4,096 vectors in at least 1,023 x 10 + 3 = 10,233 cycles
   if they never wait, 4.5 cycles inside 2.5 x 4,095 = 10,237.5. Traced on the RTL of
   ``10d4e32`` (seed 111, 10,303 cycles from cycle 870 to 11,173; a per-cycle probe bound into
   vtm_top in the build folder, not in the product: lane valids and credit pulses, the
   distributor's order head, source queues, reorder and lane credits and sends, the QR engines'
   and replays' outputs, the tile commands, the tile buffers' outputs and slot reports, the AXI
   read channels), every lane wait lies in the first 330 cycles:

   - The first group (engine 0) has its record at cycle 864; the distributor sends its TILE_H
     vectors in cycles 868 to 871 and the lanes take them in 870 to 873. Then the distributor
     waits 109 cycles (872 to 980) for replay 0's first TILE_Y vector, which leaves the replay
     115 cycles after the record (the replay's latency, :doc:`units/vtm_rot_replay`); engine 1's
     first TILE_H vectors are queued from cycle 883 but wait behind them in tile order. Each
     lane's second pop comes 113 to 122 cycles after its first.
   - Up to about cycle 1,175 the TILE_Y tiles of engine 0's groups leave replay 0 at its pace of
     one vector per 4 cycles while the distributor is in step with it (a group of 12 then takes
     at least 8 x 4 cycles: 0.375 vectors per cycle, below the lanes' 0.4): the lanes wait 12
     to 16 cycles between pops, four to eight times each. From then on the replays run ahead of
     the distributor (their two-tile queues filled) and no lane waits again. Of the cycles in
     which the distributor did not send, it waited for replay 0 in 202 and for replay 1 in 8,
     all before cycle 1,180, for a QR engine's vector in 1 (cycle 867) and for a tile-order
     entry in 2 (the job's end); in the other 5,998 for a lane credit; never for a reorder slot.
     So neither the QR engines nor what feeds them (tile slots, record entries, read DMA) held
     a vector that the distributor waited for.

   Per lane, the pop gaps above the 10-cycle interval sum to 129 to 147 cycles, all before
   cycle 1,200; the run ends 70 cycles above 10,233. Neither part is in the job manager, tile
   buffer, read DMA or distributor: the wait is the replay's latency and pace at the first
   groups. Estimates of what would remove it (not built): sending later groups' TILE_H vectors
   ahead of the first group's TILE_Y vectors (sequence numbers in tile order, the reorder
   window checked per vector) would give the lanes the 16 such vectors queued by cycle 980,
   against about 44 the lanes take in that time, so about half the first wait would remain; a
   replay latency shorter by L cycles shortens the first wait by L, and the pace of one vector
   per 4 cycles per replay still costs the second part; holding the first vectors back until
   the TILE_Y vectors are there only moves the start of the measurement (doorbell to interrupt
   unchanged) and is not done.

Lane FIFO depth
   LANE_DEPTH 2: a lane's next vector arrives 5 cycles after its pop (credit pulse, credit
   counter, distributor send, two registers, lane FIFO), inside the 10 cycles a lane takes per
   vector at K = 10.

Detection lane interval: one vector every K cycles for 4 <= K <= 16 and every 4 cycles for
K < 4, for every size except the combinations bounded by the discarded-path unit, which the
detection chapter (``spec/detect``) lists with their interval.

Single-vector job, doorbell to interrupt, budget of 700 core cycles for every size:

======================================  ============================
Step                                    Budget (core cycles)
======================================  ============================
APB crossing of the doorbell            about 10
descriptor read                         about 45
H and y read                            about 45
QR engine                               155 measured (limit 200)
detection lane                          2 NT (I + 6) + (I - 1) + 20
LLR write and B response                about 45
status write-back and B response        about 45
======================================  ============================

I = max(K, 4). The QR figure is the 4 x 4 one-y tile of ``make run-tb_qr_perf``; the lane term
is the latency target of ``spec/detect`` (section "Interval and latency contract"), not a
measurement. The other rows are design estimates. For NT = 4 and K = 16 the lane term is 211
cycles and the sum is about 556 cycles. No step may wait for a timer or for a buffer to fill
before it issues.
