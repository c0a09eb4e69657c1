Performance
===========

Targets
-------

The customer's targets, as the requirements state them, for the macro-cell configuration. Each
target has the make target that measures it. No measurement exists yet: no performance test has
been written and none has been run.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Target (customer text)
     - Measured by
     - Result
   * - "With 4x4 64-QAM at K=10, the four lanes together take one vector every 2.5 cycles,
       sustained over a 4,096-vector job with 12 subcarriers per H, with read utilization below
       60% and write utilization below 75% against a 40-cycle memory model."
     - no make target yet
     - not yet measured
   * - "Each QR engine keeps its 40-cycle interval, with H-in to R-out latency within 200
       cycles."
     - no make target yet
     - not yet measured
   * - "A single-vector job finishes within 700 cycles from doorbell to interrupt."
     - no make target yet
     - not yet measured
   * - "Enabling trace and all counters costs no more than 1% of throughput."
     - no make target yet
     - not yet measured

The first target needs G = 12, which the block rejects until the rotation replay is built
(:doc:`known-issues`); the last needs the trace and the counters, which are not built. When a
measuring test lands it is named in this table and its measured value is entered beside the
target, in cycles of the core clock; the targets themselves do not change.

Throughput and latency budget
-----------------------------

The design budget for the macro-cell configuration, 4 x 4 64-QAM, K = 10, G = 12. "Need" is the
rate the throughput target implies (one vector every 2.5 cycles is 0.4 vectors per cycle);
"capacity designed" is what the units are designed to sustain.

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

Detection lane interval: one vector every K cycles for 4 <= K <= 16 and every 4 cycles for
K < 4, for every size except the combinations bounded by the discarded-path unit, which the
detection chapter (``spec/detect``) lists with their interval.

Single-vector job, doorbell to interrupt, budget of 700 core cycles for every size:

======================================  ======================
Step                                    Budget (core cycles)
======================================  ======================
APB crossing of the doorbell            about 10
descriptor read                         about 45
H and y read                            about 45
QR engine                               at most 160 (limit 200)
detection lane                          about 2 NT (K + 6) + 20
LLR write and B response                about 45
status write-back and B response        about 45
======================================  ======================

For NT = 4 and K = 16 the lane term is 196 cycles and the sum is about 546 cycles. No step may
wait for a timer or for a buffer to fill before it issues.
