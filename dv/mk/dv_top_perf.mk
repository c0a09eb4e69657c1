# Top-level performance and corner-case tests (dv/tests/top), built and run by the dv_top_test
# macro of dv_top.mk, macro-cell configuration only (the targets and corner cases are stated
# for it). top_latency's run line is in dv_top.mk.
$(eval $(call dv_top_test,top_throughput,macro,111))
$(eval $(call dv_top_test,top_qr_interval,macro,112))
$(eval $(call dv_top_test,top_abort_lanes,macro,113))
$(eval $(call dv_top_test,top_desc_err_rob_full,macro,114))
TESTS += top_throughput top_qr_interval top_abort_lanes top_desc_err_rob_full
