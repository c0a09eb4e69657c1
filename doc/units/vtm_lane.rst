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

Not written yet.
