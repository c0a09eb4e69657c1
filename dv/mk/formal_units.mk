# Formal proofs of rules local to a unit above the common cells (SymbiYosys, dv/formal), with the
# common_formal macro of dv/mk/common.mk: each target passes only when every task listed has its
# PASS marker, under the wall-clock limit of COMMON_FORMAL_LIMIT; an undecided (UNKNOWN) or
# timed-out proof fails. Each property of a proof is also a concurrent assertion of the unit's
# bound checker in simulation, where the test-bench can observe it (the formal wrappers say
# which).
#   make formal-reorder   vtm_out_reorder: in-order retire, data kept, freed slots accepted,
#                         bounded wait of the next vector, lane grants (two lanes, four slots)

$(eval $(call common_formal,reorder,vtm_out_reorder.sby,prove cover))

.PHONY: formal-units
formal-units: formal-reorder
formal: formal-units
