# Unit testbench of the R/z distributor (dv/tests/dist): a cycle-level reference model of
# vtm_rz_dist written from its unit page, with job-manager, source, lane and reorder models.
#   make run-tb_dist_<name>       macro-cell parameters (2 engines, 4 lanes, LANE_DEPTH 2,
#                                 REC_DEPTH 8, 128 reorder entries)
#   make run-tb_dist_<name>_tc    test-chip parameters (1 engine, 1 lane, LANE_DEPTH 2,
#                                 REC_DEPTH 8, 16 reorder entries)
# Each builds with Verilator (once per parameter set, under a lock so that parallel tests share
# the build) and runs the test with its fixed seed. The design list is the product list; a
# planted-bug copy is run by pointing TB_DIST_RTL_F at a list of that copy and TB_DIST_BUILD at
# a build folder of its own.
TB_DIST_BUILD ?= $(BUILD)/tb-dist
TB_DIST_RTL_F ?= $(RTL_F)
# Extra Verilator options of these builds only; the C++ build uses at most two jobs.
TB_DIST_VL_EXTRA ?=
TB_DIST_VL_FLAGS = -j 2 $(TB_DIST_VL_EXTRA)
# Bound checker of the unit and its bind file; a test fails without them.
TB_DIST_CHK := $(wildcard dv/checkers/vtm_rz_dist_chk.sv dv/checkers/vtm_rz_dist_bind.sv)

# tb_dist_bin: $(1) build name, $(2) Verilator sources and options. Target tb-dist-build-$(1)
# runs Verilator under the build's lock.
define tb_dist_bin
.PHONY: tb-dist-build-$(1)
tb-dist-build-$(1):
	@mkdir -p $(TB_DIST_BUILD)/$(1)
	@flock $(TB_DIST_BUILD)/$(1).lock $(VERILATOR) $(VL_SIM_FLAGS) $(TB_DIST_VL_FLAGS) $(2) \
	  -Mdir $(TB_DIST_BUILD)/$(1) -o V$(1) >$(TB_DIST_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 60 $(TB_DIST_BUILD)/$(1)/build.log; echo "build of $(1) failed"; exit 1; }
endef

# tb_dist_sim: $(1) test name (also the test the binary runs, +TEST=), $(2) build name, $(3)
# seed (each stripped: a line break inside a call adds a space). The simulator's own exit status
# counts: an assertion that stops the run fails the test. Each test has a cycle watchdog in the
# testbench top.
define tb_dist_sim
.PHONY: run-$(strip $(1))
run-$(strip $(1)):
	@test "$(words $(TB_DIST_CHK))" = 2 || { echo "$(1): bound checker of vtm_rz_dist missing"; \
	  echo "TEST FAILED (checker missing)"; exit 1; }
	@echo "build $(strip $(2)) for $(strip $(1)): $(TB_DIST_RTL_F)"
	@$(MAKE) --no-print-directory tb-dist-build-$(strip $(2)) \
	  || { echo "$(1): build failed"; echo "TEST FAILED (build)"; exit 1; }
	@$(TB_DIST_BUILD)/$(strip $(2))/V$(strip $(2)) +TEST=$(strip $(1)) +SEED=$(strip $(3)) \
	  +verilator+rand+reset+2 $(call vl_cov_run,$(strip $(1))) +verilator+seed+$(strip $(3)) \
	  || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

TB_DIST_SRC := -f $(TB_DIST_RTL_F) -f dv/common/common_chk.f $(TB_DIST_CHK) \
  -f dv/tests/dist/tb_dist.f --top-module tb_dist
TB_DIST_SRC_MC := $(TB_DIST_SRC) -GNUM_QR=2 -GNUM_LANES=4 -GLANE_DEPTH=2 -GREC_DEPTH=8 \
  -GREORDER_DEPTH=128
TB_DIST_SRC_TC := $(TB_DIST_SRC) -GNUM_QR=1 -GNUM_LANES=1 -GLANE_DEPTH=2 -GREC_DEPTH=8 \
  -GREORDER_DEPTH=16

$(eval $(call tb_dist_bin,dist_mc,$(TB_DIST_SRC_MC)))
$(eval $(call tb_dist_bin,dist_tc,$(TB_DIST_SRC_TC)))
TEST_BUILDS += tb-dist-build-dist_mc tb-dist-build-dist_tc

# Test names and fixed seeds (macro cell, then test chip).
TB_DIST_TESTS := random:401:411 kill:402:412 backpressure:403:413 rate:404:414 lanes:405:415
tb_dist_w = $(word $(2),$(subst :, ,$(1)))
$(foreach t,$(TB_DIST_TESTS),$(eval $(call tb_dist_sim,tb_dist_$(call tb_dist_w,$(t),1),dist_mc,\
  $(call tb_dist_w,$(t),2))))
$(foreach t,$(TB_DIST_TESTS),$(eval $(call tb_dist_sim,tb_dist_$(call tb_dist_w,$(t),1)_tc,\
  dist_tc,$(call tb_dist_w,$(t),3))))
TB_DIST_ALL := $(foreach t,$(TB_DIST_TESTS),tb_dist_$(call tb_dist_w,$(t),1) \
  tb_dist_$(call tb_dist_w,$(t),1)_tc)

TESTS += $(TB_DIST_ALL)
