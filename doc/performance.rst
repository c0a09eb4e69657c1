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
     - **not met**: the specified job (G = 12) is rejected as bad descriptor until the rotation
       replay is built. The same sizes with G = 4 (seed 111): 5.808 cycles per vector at the
       lanes, read 2.0 beats per vector (80 % at the target rate; 33.6 % of the cycles measured),
       write 1.5 beats per vector (60 % at the target rate). The test fails (:doc:`known-issues`).
   * - "Each QR engine keeps its 40-cycle interval, with H-in to R-out latency within 200
       cycles."
     - ``make run-top_qr_interval``
     - met (seed 112): 160 tiles on the two engines, none kept waiting past 40 cycles; 4 x 4
       H-in to R-out 175 to 196 cycles
   * - "A single-vector job finishes within 700 cycles from doorbell to interrupt."
     - ``make run-top_latency``
     - met (seed 107): worst 594 cycles, at 4 x 4 256-QAM K = 16; no size above 700
   * - "Enabling trace and all counters costs no more than 1% of throughput."
     - none (trace and counters not built)
     - not measurable

When a result is recorded it is entered beside its target, in cycles of the core clock, with the
seed of the run; the targets themselves do not change.

Unit-level measurements
-----------------------

- QR engine, ``make run-tb_qr_perf`` (seed 205, engine alone, MOD_MAX 256-QAM, TEST PASSED):
  4 x 4 with four y vectors back to back, mean interval 39.33 cycles (target 40), latency from
  the first input element to the first output vector up to 196 cycles in that stream (target
  200); an isolated 4 x 4 tile with four y 175 cycles. 300 tiles of 4 x 4 with four y offered
  every 40 cycles are taken without lag, latency up to 196 cycles.
- Detection lane, ``make run-tb_lane_latency`` (seed 107): latency from the input FIFO pop to
  the lane output 143 to 144 cycles at 4 x 4 64-QAM K = 10 (target 157), 199 cycles at 4 x 4
  256-QAM K = 16 (target 211); 102 to 104 cycles at 4 x 4 64-QAM K = 4 (target 103), so the
  test fails. ``make run-tb_lane_interval`` (seed 103): fails at NT = 3 16-QAM K = 5 (158 cycles
  for 31 vectors, limit 157); ``make run-tb_lane_tc_interval`` fails at NT = 3 16-QAM K = 4
  (128 cycles for 31 vectors, limit 126). Every other size streamed meets one vector every
  max(K, 4) cycles, 4 x 4 64-QAM K = 10 included (:doc:`known-issues`).

Throughput and latency budget
-----------------------------

The design budget for the macro-cell configuration, 4 x 4 64-QAM, K = 10, G = 12. "Need" is the
rate the throughput target implies (one vector every 2.5 cycles is 0.4 vectors per cycle);
"capacity designed" is what the units are designed to sustain. The rotation replay row is the
design figure of a unit that is not built. Without it G is at most 4 and every four vectors need
a QR engine tile: the two engines (one 4 x 4 tile of four y every 40 cycles each) then limit the
block to 0.2 vectors per cycle, one vector every 5 cycles, for 4 x 4 sizes.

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
