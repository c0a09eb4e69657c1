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

Measured with ``make run-tb_lane`` (seed 1, macro-cell set: 12,199 vectors, LLRs, counters,
survivor lists and tags all equal to the reference model, no bound-checker assertion), FIFO pop
to ``lane_rob_valid_o`` of isolated vectors: NT = 4 256-QAM K = 16: 201 cycles (target 211);
NT = 4 64-QAM K = 10: 145 .. 148 (157); NT = 3 256-QAM K = 12: 130 (139); NT = 2 16-QAM
K = 4: 59 .. 61 (63); NT = 1 QPSK K = 1: 27 (43); NT = 4 64-QAM K = 4 (a DP-bound size):
102 .. 104 (103), above the target. The same run fails its interval check for NT = 4 QPSK
K = 4 (127 cycles for 31 vectors, limit 126). Both misses are after the level pipeline (the
last-level unit did not take the last stage's paths in time in the K = 4 interval case that was
probed); they are open.

Timing
------

One level stage alone, ``make syn-lane-level`` (asap7, 2 ns, synthesized netlist before
placement, ideal clock, 30% of the period on each port; stage ST = 6, K_MAX = 16, 256-QAM):
worst setup slack +34.1 ps at the slow corner (input ``up_kb_i`` into the first-child
products), worst register-to-register setup slack +435.1 ps (slow corner), +686.4 ps setup at
the fast corner, worst hold slack +44.6 ps. Details in :doc:`lane`, section "Timing". The whole
lane and the DP and last-level units were not synthesized by this target.
