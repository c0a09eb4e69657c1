# Lane unit testbench (dv/tests/lane): class-based environment, bit-exact scoreboard against the
# detection reference model over DPI (LLRs, counters, survivor list; and, in every test, the
# K-Best and discarded paths leaving every level stage against the model's lists of every level,
# seen by a monitor bound to the ports of vtm_kb_level), every bound checker of the lane
# (dv/common/common_chk.f, dv/tests/lane/tb_lane_chk.f), a cycle watchdog.
#   make run-tb_lane_<test>     one test on its fixed seed (list below; tb_lane_tc_<test> are the
#                               same tests on the test-chip set); run-tb_lane_dp_hold prints, per
#                               DP-bound size, how often a vector holds a DP place beyond I
#   make run-tb_lane            every test in turn on one seed (TB_LANE_SEED), macro-cell set
# One simulator build per parameter set, shared by its tests (built on first use, under a lock,
# in $(TB_LANE_BUILD)/<set>): mc = macro-cell (K_MAX 16, 256-QAM, IN_DEPTH 2), tc = test-chip
# (K_MAX 4, 64-QAM, IN_DEPTH 1). TB_LANE_RTL_F names the lane's file list (default the
# product's); a planted-bug copy is run by pointing it, and TB_LANE_BUILD, at the copy.
TB_LANE_BUILD ?= $(BUILD)/tb-lane
TB_LANE_RTL_F ?= rtl/lane/lane.f
TB_LANE_SEED ?= 1
# Extra Verilator flags of a build (empty for the suite).
TB_LANE_XFLAGS ?=
# Checker list of the lane (the netlist simulation, dv/mk/netlist.mk, names one without the
# checkers bound inside the lane).
TB_LANE_CHK_F ?= dv/tests/lane/tb_lane_chk.f
TB_LANE_SRC = -f $(PKG_F) -f rtl/common/common.f -f $(TB_LANE_RTL_F) -f dv/common/common_chk.f \
  -f $(TB_LANE_CHK_F) -f dv/tests/lane/tb_lane.f
TB_LANE_DEPS = $(wildcard rtl/pkg/*.sv rtl/common/*.sv $(dir $(TB_LANE_RTL_F))*.sv \
  $(dir $(TB_LANE_RTL_F))*.svh \
  $(TB_LANE_RTL_F) dv/common/*.sv dv/checkers/vtm_lane_*.sv dv/checkers/vtm_kb_*.sv \
  dv/checkers/vtm_dp_unit_*.sv dv/checkers/vtm_llr_unit_*.sv dv/checkers/lane_dp_llr_chk.f \
  dv/tests/lane/* $(MODEL_DET_SRC) $(MODEL_DET_HDR))

# tb_lane_build: $(1) parameter set, $(2) its parameters (-G...). The generated C++ is compiled
# in two groups of files (Verilator's default for two build jobs): the macro-cell set took 248
# CPU seconds that way against 311 with every file compiled on its own (cores 0 and 1).
define tb_lane_build
TB_LANE_BIN_$(1) = $(TB_LANE_BUILD)/$(1)/Vtb_lane
$(TB_LANE_BUILD)/$(1)/Vtb_lane: $$(TB_LANE_DEPS)
	@mkdir -p $(TB_LANE_BUILD)/$(1)
	@echo "build tb_lane ($(1)): $(TB_LANE_RTL_F) $(2), log $(TB_LANE_BUILD)/$(1)/build.log"
	@$(TB_LANE_BUILD_WRAP) $(VERILATOR) $(VL_SIM_FLAGS) --build-jobs 2 $(TB_LANE_XFLAGS) \
	  -Mdir $(TB_LANE_BUILD)/$(1) --top-module tb_lane -o Vtb_lane $(2) $(TB_LANE_SRC) \
	  $(CURDIR)/$(MODEL_DET_SRC) -CFLAGS -I$(CURDIR)/dv/model \
	  >$(TB_LANE_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 30 $(TB_LANE_BUILD)/$(1)/build.log; rm -f $$@; exit 1; }
endef

$(eval $(call tb_lane_build,mc,-GK_MAX=16 -GMOD_MAX=3 -GIN_DEPTH=2))
$(eval $(call tb_lane_build,tc,-GK_MAX=4 -GMOD_MAX=2 -GIN_DEPTH=1))
TEST_BUILDS += $(TB_LANE_BUILD)/mc/Vtb_lane $(TB_LANE_BUILD)/tc/Vtb_lane

# tb_lane_test: $(1) test name, $(2) parameter set, $(3) +TEST name, $(4) seed, $(5) cycle
# watchdog. The build runs under a lock so that parallel tests of one set build it once. The
# simulator's exit status counts: an assertion that stops the run fails the test.
define tb_lane_test
.PHONY: run-$(1)
run-$(1):
	@mkdir -p $(TB_LANE_BUILD)/$(2)
	@flock $(TB_LANE_BUILD)/$(2).lock $(MAKE) --no-print-directory $(TB_LANE_BUILD)/$(2)/Vtb_lane \
	  || { echo "TEST FAILED (build)"; exit 1; }
	@echo "run $(1): set $(2), +TEST=$(3), seed $(4), watchdog $(5) cycles"
	@$(TB_LANE_BUILD)/$(2)/Vtb_lane +verilator+rand+reset+2 \
	  $(call vl_cov_run,$(strip $(1))) +verilator+seed+$(4) +TEST=$(3) \
	  +WATCHDOG=$(5) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

$(eval $(call tb_lane_test,tb_lane_sizes,mc,sizes,101,400000))
$(eval $(call tb_lane_test,tb_lane_streams,mc,streams,102,400000))
$(eval $(call tb_lane_test,tb_lane_interval,mc,interval,103,400000))
$(eval $(call tb_lane_test,tb_lane_corners,mc,corners,104,400000))
$(eval $(call tb_lane_test,tb_lane_ties,mc,ties,105,400000))
$(eval $(call tb_lane_test,tb_lane_pressure,mc,pressure,106,400000))
$(eval $(call tb_lane_test,tb_lane_latency,mc,latency,107,100000))
$(eval $(call tb_lane_test,tb_lane_dp_hold,mc,dp_hold,108,2000000))
$(eval $(call tb_lane_test,tb_lane_tc_sizes,tc,sizes,201,400000))
$(eval $(call tb_lane_test,tb_lane_tc_streams,tc,streams,202,400000))
$(eval $(call tb_lane_test,tb_lane_tc_interval,tc,interval,203,400000))
$(eval $(call tb_lane_test,tb_lane_tc_corners,tc,corners,204,400000))
$(eval $(call tb_lane_test,tb_lane_tc_ties,tc,ties,205,400000))
$(eval $(call tb_lane_test,tb_lane_tc_pressure,tc,pressure,206,400000))
$(eval $(call tb_lane_test,tb_lane_tc_latency,tc,latency,207,100000))
$(eval $(call tb_lane_test,tb_lane_tc_dp_hold,tc,dp_hold,208,1000000))
$(eval $(call tb_lane_test,tb_lane_sorter_full,mc,sorter_full,109,1000000))
$(eval $(call tb_lane_test,tb_lane_tc_sorter_full,tc,sorter_full,209,1000000))
$(eval $(call tb_lane_test,tb_lane,mc,all,$(TB_LANE_SEED),3000000))

# In the suite: every test but tb_lane, which runs all phases in one (by name only). A test that
# fails today is on dv/known_failures.txt with its reason.
TESTS += tb_lane_sizes tb_lane_streams tb_lane_interval tb_lane_corners tb_lane_ties \
  tb_lane_pressure tb_lane_latency tb_lane_dp_hold
TESTS += tb_lane_tc_sizes tb_lane_tc_streams tb_lane_tc_interval tb_lane_tc_corners \
  tb_lane_tc_ties tb_lane_tc_pressure tb_lane_tc_latency tb_lane_tc_dp_hold
TESTS += tb_lane_sorter_full tb_lane_tc_sorter_full
