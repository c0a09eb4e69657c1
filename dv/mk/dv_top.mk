# Top-level verification environment (dv/tb, dv/tests/top, dv/model/vtm_model_sys.*).
# One Verilator build per shipped configuration, $(BUILD)/dv-top/<cfg>/Vvtm_top_tb, with every
# bound checker of the design (dv/common, dv/checkers) and the reference model (DPI-C); each
# test is a make target run-<test> that runs the test on the configurations listed for it, with
# a fixed seed and a random initial state, and passes only if it passes on each.
# DV_TOP_RTL_F names the design file list (default: the product list); a planted-bug copy is
# run by pointing it at a list of that copy and DV_TOP_BUILD at a folder of its own. While the
# product list does not name vtm_top's own list yet, rtl/top/top.f is added to the build (only
# when vtm_top.sv is in neither).
#   make run-<test>         one test on its configurations (list below), fixed seed
#   make dv-top-tests       every top-level test, with the known-failures list
#   make dv-top-coverage    cover-point report of the coverage data of the tests run so far
DV_TOP_BUILD ?= $(BUILD)/dv-top
DV_TOP_RTL_F ?= $(RTL_F)
DV_TOP_TB_F := dv/tb/dv_top.f
DV_TOP_MODEL := dv/model/vtm_model_sys.cpp dv/model/vtm_model_qr.cpp dv/model/vtm_model_det.cpp
# Bound checkers of the units vtm_top instantiates (dv/checkers/<unit>_*.sv), for each unit whose
# RTL file is in the design file list (expanded through its -f lists).
DV_TOP_RTL_LIST := $(shell f() { while read -r a b; do case "$$a" in (-f) f < "$$b";; \
  (//*|"") ;; (*) echo "$$a";; esac; done; }; f < $(DV_TOP_RTL_F))
DV_TOP_TOP_F := $(if $(filter %/vtm_top.sv,$(DV_TOP_RTL_LIST)),,-f rtl/top/top.f)
# The replay probes (dv/tb/vtm_probe_bind.sv) are bound when the design has the rotation replay.
DV_TOP_REPLAY := $(if $(filter %/vtm_rot_replay.sv,$(DV_TOP_RTL_LIST)),+define+VTM_TB_REPLAY)
DV_TOP_CHK_UNITS := vtm_apb_cdc vtm_regs vtm_job_mgr vtm_rd_dma vtm_tile_buf vtm_qr_engine \
  vtm_rot_replay vtm_rz_dist vtm_lane vtm_dp_unit vtm_llr_unit vtm_out_reorder vtm_wr_dma vtm_dbg
DV_TOP_UNIT_CHK := $(foreach u,$(DV_TOP_CHK_UNITS),$(if $(filter %/$(u).sv,$(DV_TOP_RTL_LIST)),\
  $(sort $(wildcard dv/checkers/$(u)_*.sv))))
DV_TOP_DEPS := $(filter-out %.py,$(wildcard dv/tb/* dv/tests/top/* dv/checkers/*.sv dv/common/*.sv \
  dv/common/*.f dv/model/*.cpp dv/model/*.h rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh)) \
  $(DV_TOP_RTL_F)
# Compile jobs of one top-level build, per configuration (make test's shared-build stage gives
# the macro cell, the longest build, all of JOBS and the test chip half of it). The generated C++
# is compiled in DV_TOP_GROUPS groups of files whatever the number of jobs: fewer groups cost
# less compile time in all, but one group is the smallest piece a job can take (with the
# default, one group per job, a two-core build of the macro cell would put its 150 MB of
# per-cycle code in one file).
DV_TOP_JOBS ?= $(JOBS)
DV_TOP_JOBS_macro ?= $(DV_TOP_JOBS)
DV_TOP_JOBS_testchip ?= $(DV_TOP_JOBS)
DV_TOP_GROUPS ?= 8
DV_TOP_VFLAGS = $(VL_SIM_FLAGS) --timescale 1ns/1ps --coverage-user -Wno-TIMESCALEMOD \
  --output-groups $(DV_TOP_GROUPS) \
  -CFLAGS -I$(abspath dv/model) --top-module vtm_top_tb
DV_TOP_CFG_macro :=
DV_TOP_CFG_testchip := +define+VTM_TB_TESTCHIP

# dv_top_build: $(1) configuration (macro or testchip).
define dv_top_build
$(DV_TOP_BUILD)/$(1)/Vvtm_top_tb: $(DV_TOP_DEPS)
	@mkdir -p $(DV_TOP_BUILD)/$(1)
	@echo "dv-top: building the $(1) configuration ($(DV_TOP_RTL_F) $(DV_TOP_TOP_F))"
	@t0=$$$$(date +%s); TIMEFORMAT='%U s user, %S s system'; \
	  { time $(DV_TOP_BUILD_WRAP) $(VERILATOR) $(DV_TOP_VFLAGS) -j $(DV_TOP_JOBS_$(1)) \
	  $(DV_TOP_CFG_$(1)) $(DV_TOP_REPLAY) \
	  -f $(DV_TOP_RTL_F) \
	  $(DV_TOP_TOP_F) -f dv/common/common_chk.f $(DV_TOP_UNIT_CHK) -f $(DV_TOP_TB_F) \
	  $(abspath $(DV_TOP_MODEL)) -Mdir $(DV_TOP_BUILD)/$(1) -o Vvtm_top_tb \
	  >$(DV_TOP_BUILD)/$(1)/build.log 2>&1; } 2>$(DV_TOP_BUILD)/$(1)/build.cpu \
	  || { tail -40 $(DV_TOP_BUILD)/$(1)/build.log; rm -f $$@; exit 1; }; \
	  echo "dv-top: $(1) configuration built in $$$$(( $$$$(date +%s) - t0 )) s" \
	  "(-j $(DV_TOP_JOBS_$(1)), $$$$(cat $(DV_TOP_BUILD)/$(1)/build.cpu))" \
	  | tee -a $(DV_TOP_BUILD)/$(1)/build.log
endef

$(eval $(call dv_top_build,macro))
$(eval $(call dv_top_build,testchip))
# Under COVERAGE=1 (dv/mk/coverage.mk) each build runs under DV_TOP_BUILD_WRAP, the lock of the
# machine's large builds, and the test chip's waits for the macro cell's, so that make test's
# second build slot builds the unit simulators meanwhile instead of waiting in the lock.
ifeq ($(COVERAGE),1)
$(DV_TOP_BUILD)/testchip/Vvtm_top_tb: | $(DV_TOP_BUILD)/macro/Vvtm_top_tb
endif

# dv_top_test: $(1) test (class in dv/tests/top), $(2) configurations, $(3) seed, $(4) time limit
# of one run in seconds (default 900; a wall-clock limit that stops a hung run, not a result).
# The simulator's exit status counts: an assertion or $fatal that stops the run fails the test.
define dv_top_test
DV_TOP_TESTS += $(1)
.PHONY: run-$(1)
run-$(1):
	@fail=0; for c in $(2); do \
	  mkdir -p $(DV_TOP_BUILD); \
	  flock $(DV_TOP_BUILD)/$$$$c.lock $(MAKE) --no-print-directory $(DV_TOP_BUILD)/$$$$c/Vvtm_top_tb \
	    || { echo "TEST FAILED (build of the $$$$c configuration)"; exit 1; }; \
	  mkdir -p $(DV_TOP_BUILD)/$$$$c/$(1); \
	  timeout $(if $(4),$(4),900) $(DV_TOP_BUILD)/$$$$c/Vvtm_top_tb \
	    +TEST=$(1) +SEED=$(3) +verilator+seed+$(3) \
	    +verilator+rand+reset+2 +verilator+coverage+file+$(DV_TOP_BUILD)/$$$$c/$(1)/coverage.dat \
	    >$(DV_TOP_BUILD)/$$$$c/$(1)/sim.log 2>&1; rc=$$$$?; \
	  sed "s/^/[$$$$c] /" $(DV_TOP_BUILD)/$$$$c/$(1)/sim.log; \
	  if [ $$$$rc -ne 0 ] || ! grep -q "^TEST PASSED" $(DV_TOP_BUILD)/$$$$c/$(1)/sim.log; then \
	    echo "[$$$$c] simulator exit status $$$$rc"; fail=1; fi; \
	done; \
	if [ $$$$fail -eq 0 ]; then echo "TEST PASSED"; else echo "TEST FAILED"; exit 1; fi
endef

DV_TOP_TESTS :=
$(eval $(call dv_top_test,top_e2e_4x4_qam64,macro testchip,101))
$(eval $(call dv_top_test,top_random_jobs,macro testchip,102))
$(eval $(call dv_top_test,top_unaligned,macro testchip,103))
$(eval $(call dv_top_test,top_backpressure,macro testchip,104))
$(eval $(call dv_top_test,top_reset_traffic,macro testchip,105))
$(eval $(call dv_top_test,top_rand_init,macro testchip,106))
$(eval $(call dv_top_test,top_latency,macro,107))
$(eval $(call dv_top_test,top_errors,macro testchip,108))
# Ring arbitration and drain (both configurations: eight rings on the macro cell, two on the
# test chip); drain, abort and step writes across a halt and across the end of a drain.
$(eval $(call dv_top_test,top_ring_wrr,macro testchip,119))
$(eval $(call dv_top_test,top_ring_drain,macro testchip,120))
$(eval $(call dv_top_test,top_ring_ctrl_race,macro testchip,138))
# A light ring among heavy rings whose groups need record entries (the dispatcher checker's
# bound counts only slot waits since the ring's last record wait).
$(eval $(call dv_top_test,top_disp_rec_wait,macro testchip,141))
$(eval $(call dv_top_test,top_replay_random,macro testchip,115))
$(eval $(call dv_top_test,top_replay_store_full,macro testchip,116))
$(eval $(call dv_top_test,top_replay_abort,macro testchip,117))
$(eval $(call dv_top_test,top_replay_rd_err,macro testchip,118))
# Debug unit: counters, trace, capture, single-step, PSTRB; the throughput cost of the debug
# functions (macro-cell, the requirement's configuration).
$(eval $(call dv_top_test,top_dbg_counters,macro testchip,121))
$(eval $(call dv_top_test,top_dbg_trace,macro testchip,122,2700))
$(eval $(call dv_top_test,top_dbg_capture,macro testchip,123))
$(eval $(call dv_top_test,top_dbg_step,macro testchip,124))
$(eval $(call dv_top_test,top_dbg_pstrb,macro testchip,125))
$(eval $(call dv_top_test,top_dbg_cost,macro,126))

# Every top-level test is in the suite (the performance and corner-case tests of
# dv/mk/dv_top_perf.mk add themselves). A test that fails today is on dv/known_failures.txt with
# its reason.
TESTS += top_e2e_4x4_qam64 top_random_jobs top_unaligned top_backpressure top_reset_traffic \
  top_rand_init top_latency top_errors top_replay_random top_replay_store_full top_replay_abort \
  top_replay_rd_err top_ring_wrr top_ring_drain top_ring_ctrl_race top_disp_rec_wait \
  top_dbg_counters top_dbg_trace top_dbg_capture top_dbg_step top_dbg_pstrb top_dbg_cost

# Both simulator builds (the macro-cell one took 18 to 22 minutes at -j 2 here): run before a
# suite whose per-test time limit would otherwise include them.
.PHONY: dv-top-build
dv-top-build: $(DV_TOP_BUILD)/macro/Vvtm_top_tb $(DV_TOP_BUILD)/testchip/Vvtm_top_tb
TEST_BUILDS += $(DV_TOP_BUILD)/macro/Vvtm_top_tb $(DV_TOP_BUILD)/testchip/Vvtm_top_tb

.PHONY: dv-top-tests
dv-top-tests:
	@$(PYTHON) dv/scripts/run_suite.py --jobs $(JOBS) --build $(BUILD) \
	  --known dv/known_failures.txt $(DV_TOP_TESTS)

# Cover points: the covergroup bins of every coverage data file the tests left in DV_TOP_BUILD
# (both configurations), merged by verilator_coverage, reported bin by bin and against the test
# plan's features by dv/tb/vtm_cov_report.py. Fails when there is no data to report.
VERILATOR_COVERAGE ?= verilator_coverage
.PHONY: dv-top-coverage
dv-top-coverage:
	@files=$$(ls $(DV_TOP_BUILD)/*/*/coverage.dat 2>/dev/null); \
	  test -n "$$files" || { echo "dv-top-coverage: no coverage data under $(DV_TOP_BUILD)"; \
	  echo "COVERAGE REPORT FAILED"; exit 1; }; \
	  echo "dv-top-coverage: merging" $$files; \
	  $(VERILATOR_COVERAGE) --write $(DV_TOP_BUILD)/coverage.dat $$files \
	  && $(PYTHON) dv/tb/vtm_cov_report.py $(DV_TOP_BUILD)/coverage.dat
