# Top-level tests of per-ring bandwidth regulation and coarse clock gating (dv/tests/top), on
# both configurations, built and run by the dv_top_test macro of dv_top.mk; top_cg_compare by
# the rule below.
#   make run-top_bw_share         regulated ring's rate, rate 0, rate change, weights of the rest
#   make run-top_bw_drain_abort   DRAIN and ABORT of a throttled ring, BW_LEVEL after charges
#   make run-top_bw_step_err      single-step, a bad descriptor and a read error on a throttled
#                                 ring (test chip: two rings, one throttled and one not)
#   make run-top_cg_compare       gating on against gating off: same signature, both passing
$(eval $(call dv_top_test,top_bw_share,macro testchip,131))
$(eval $(call dv_top_test,top_bw_drain_abort,macro testchip,132))
$(eval $(call dv_top_test,top_bw_step_err,testchip,134))

# top_cg_compare: each configuration runs the test twice with the same seed, with clock gating
# on (reset value) and with +CG_OFF (CTRL.CG_DIS 1); both runs must pass and print the same
# "cg signature" line (AXI handshakes with their cycles, bytes written, end cycle).
DV_TOP_CG_SEED := 133
DV_TOP_TESTS += top_cg_compare
.PHONY: run-top_cg_compare
run-top_cg_compare:
	@fail=0; for c in macro testchip; do \
	  mkdir -p $(DV_TOP_BUILD); \
	  flock $(DV_TOP_BUILD)/$$c.lock $(MAKE) --no-print-directory $(DV_TOP_BUILD)/$$c/Vvtm_top_tb \
	    || { echo "TEST FAILED (build of the $$c configuration)"; exit 1; }; \
	  for m in on off; do \
	    d=$(DV_TOP_BUILD)/$$c/top_cg_compare_$$m; mkdir -p $$d; \
	    arg=; if [ $$m = off ]; then arg=+CG_OFF; fi; \
	    timeout 1800 $(DV_TOP_BUILD)/$$c/Vvtm_top_tb +TEST=top_cg_compare $$arg \
	      +SEED=$(DV_TOP_CG_SEED) +verilator+seed+$(DV_TOP_CG_SEED) +verilator+rand+reset+2 \
	      +verilator+coverage+file+$$d/coverage.dat >$$d/sim.log 2>&1; rc=$$?; \
	    sed "s/^/[$$c gating $$m] /" $$d/sim.log; \
	    if [ $$rc -ne 0 ] || ! grep -q "^TEST PASSED" $$d/sim.log; then \
	      echo "[$$c gating $$m] simulator exit status $$rc"; fail=1; fi; \
	  done; \
	  on=$$(grep "cg signature" $(DV_TOP_BUILD)/$$c/top_cg_compare_on/sim.log); \
	  off=$$(grep "cg signature" $(DV_TOP_BUILD)/$$c/top_cg_compare_off/sim.log); \
	  if [ -z "$$on" ] || [ "$$on" != "$$off" ]; then \
	    echo "[$$c] signatures differ or missing: on '$$on', off '$$off'"; fail=1; \
	  else echo "[$$c] gating on and off give the same signature"; fi; \
	done; \
	if [ $$fail -eq 0 ]; then echo "TEST PASSED"; else echo "TEST FAILED"; exit 1; fi

TESTS += top_bw_share top_bw_drain_abort top_bw_step_err top_cg_compare
