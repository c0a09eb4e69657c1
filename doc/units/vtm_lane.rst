vtm_lane (Detection lane)
=========================

RTL folder: ``rtl/lane``. This page gives the unit's contract.

Function
   One soft-output K-Best detection lane: the level pipeline of 2 * NT_MAX stages, the
   discarded-path unit and the last-level and LLR unit. The algorithm, tie rule, PED and LLR
   arithmetic are in ``spec/detect``.

Interfaces (names fixed)
   - ``dist_lane_valid_i``, ``dist_lane_data_i`` (``vtm_lane_in_t``): credit based, no ready.
   - ``lane_dist_credit_o``: pulse, one input FIFO entry freed.
   - ``kill_mask_i`` (``vtm_ctx_mask_t``).
   - ``lane_rob_valid_o``, ``lane_rob_ready_i``, ``lane_rob_data_o`` (``vtm_lane_out_t``).
   - Parameters K_MAX, MOD_MAX, IN_DEPTH (input FIFO depth, the distributor's initial credit).

Contract
   - One vector every K cycles for 4 <= K <= 16 and every 4 cycles for K below 4, except the
     combinations bounded by the discarded-path unit that ``spec/detect`` lists.
   - A vector with NT below NT_MAX enters at stage 2 (NT_MAX - NT) + 1. A stage drains before it
     accepts a vector whose sizes differ from the vector it holds.
   - Bit-exact with the reference model; LLRs in memory order in ``llr``.
   - A vector whose context's kill mask bit is set leaves with ``tag.killed`` set; every accepted
     vector leaves exactly once.

Microarchitecture
-----------------

The level pipeline and the lane top are described in :doc:`lane`, the discarded-path unit and
the last-level/LLR unit in :doc:`lane_dp_llr`. In short: an input FIFO, seven K-Best level
stages (``vtm_kb_level``: first-child block of 5 pipeline stages, insertion sorter, NC loop),
the DP unit beside them and the last-level/LLR unit. Each level takes K + 6 cycles from its
first parent to its first path one level down (with K parents); a stage that a smaller job
skips passes the vector's context in one cycle.

Measured by the lane tests on their fixed seeds, each test's own make target (macro-cell set
unless named; every output equal to the reference model in LLRs, counters, survivor list and
tag, no bound-checker assertion): FIFO pop to ``lane_rob_valid_o`` of isolated vectors
(``make run-tb_lane_latency``, seed 107): NT = 4 256-QAM K = 16: 200 cycles (target 211);
NT = 4 64-QAM K = 10: 144 (157); NT = 3 256-QAM K = 12: 130 (139); NT = 2 16-QAM K = 4:
55 .. 56 (63); NT = 1 QPSK K = 1: 28 (43); NT = 4 64-QAM K = 4 (a DP-bound size): 92 .. 96
(103); the test-chip set (``make run-tb_lane_tc_latency``) the same within one cycle. Every
interval of ``make run-tb_lane_interval`` and ``make run-tb_lane_tc_interval`` is within its
target (largest 4.06 cycles per vector for a target of 4, NT = 3 16-QAM K = 4 in the
test-chip set). Both used to miss their targets by one or two cycles because the chosen-DP
list reached the last-level unit after its banks were complete (the DP chain lagged the level
pipeline by one to three cycles per DP level), so the DP side set the output time, and in the
test-chip set (K = K_MAX = 4, two spare sorter entries) the stall reached the level stages; the
DP stage now takes the bit-occurrence table from a tap of its ZF completion, which is one stage
shorter (:doc:`lane_dp_llr`).

Timing
------

One level stage alone, ``make syn-lane-level`` (asap7, 2 ns, synthesized netlist before
placement, ideal clock, 30% of the period on each port; stage ST = 6, K_MAX = 16, 256-QAM):
worst setup slack +34.1 ps at the slow corner (input ``up_kb_i`` into the first-child
products), worst register-to-register setup slack +435.1 ps (slow corner), +686.4 ps setup at
the fast corner, worst hold slack +44.6 ps. Details in :doc:`lane`, section "Timing". The whole
lane and the DP and last-level units were not synthesized by this target.
