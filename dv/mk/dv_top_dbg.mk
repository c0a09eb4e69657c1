# Debug-unit tests added after those of dv_top.mk (dv/tests/top), built and run by its
# dv_top_test macro (make includes this fragment after dv_top.mk):
#   top_dbg_trace_err    trace events of failing jobs, descriptor errors and ring aborts
#   top_dbg_step_credit  the single-step credit held by a STEP written while no tile waits
#   top_dbg_cost_g12     the throughput cost of the debug functions on the throughput target's
#                        job (macro-cell; two runs of the 4,096-vector G = 12 job, about
#                        31,000 cycles, 110 s on a loaded machine: the default time limit)
$(eval $(call dv_top_test,top_dbg_trace_err,macro testchip,127))
$(eval $(call dv_top_test,top_dbg_step_credit,macro testchip,128))
$(eval $(call dv_top_test,top_dbg_cost_g12,macro,129))
TESTS += top_dbg_trace_err top_dbg_step_credit top_dbg_cost_g12
