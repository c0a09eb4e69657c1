# Formal proofs of rules local to a unit above the common cells (SymbiYosys, dv/formal), with the
# common_formal macro of dv/mk/common.mk: each target passes only when every task listed has its
# PASS marker, under the wall-clock limit of COMMON_FORMAL_LIMIT; an undecided (UNKNOWN) or
# timed-out proof fails. Each property of a proof is also a concurrent assertion of the unit's
# bound checker in simulation, where the test-bench can observe it (the formal wrappers say
# which).
#   make formal-reorder   vtm_out_reorder: in-order retire, data kept, freed slots accepted,
#                         bounded wait of the next vector, lane grants (two lanes, four slots);
#                         simulation: vtm_out_reorder_chk
#   make formal-dist      vtm_rz_dist: no vector to a lane without a credit, lane and reorder
#                         credits conserved, one lane per cycle (one engine, two lanes of two
#                         credits, four reorder slots); simulation: vtm_rz_dist_chk's credit
#                         model and vtm_lane_chk's no-overflow assertion
#   make formal-ring      vtm_ring_ctrl: every state change is a row of the ring state table,
#                         ABORTING and DRAINING end once nothing is in flight, no fetch or start
#                         outside RUNNING, every busy context killed while ABORTING (ring 0,
#                         every input free); simulation: the same module, bound by the
#                         job manager's unit testbench (not at the top level: its assumption
#                         that the first cycle is in reset fails at time 0 there)
#   make formal-wrdma     vtm_wr_dma (64-bit data): a bounded check, 14 cycles from reset, not a
#                         proof: W beats after their AW with WLAST on the burst's last beat, no
#                         AW on an ID still outstanding, a vector retired only after the B of
#                         the burst that carried its last byte; simulation: the write DMA
#                         unit tests' scoreboard matches each retire with answered bursts

$(eval $(call common_formal,reorder,vtm_out_reorder.sby,prove cover))
$(eval $(call common_formal,dist,vtm_rz_dist.sby,prove cover))
$(eval $(call common_formal,ring,vtm_ring_ctrl.sby,prove cover))
$(eval $(call common_formal,wrdma,vtm_wr_dma.sby,bmc cover))

.PHONY: formal-units
formal-units: formal-reorder formal-dist formal-ring formal-wrdma
formal: formal-units
