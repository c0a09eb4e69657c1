# Unit testbench of the output reorder buffer (dv/tests/reorder): vtm_out_reorder with lane and
# distributor models, an in-order queue model of the release, the bound checker
# (vtm_out_reorder_bind.sv) and the cell checkers (dv/common/common_chk.f), a cycle watchdog.
#   make run-tb_reorder_<test>      NUM_LANES 4, DEPTH 128 (macro cell)
#   make run-tb_reorder_d4_<test>   NUM_LANES 4, DEPTH 4 (smaller depth)
#   make run-tb_reorder_tc_<test>   NUM_LANES 1, DEPTH 16 (test chip)
# Tests: random, window, kill, reset, wrap. One simulator build per parameter set, shared by its
# tests (built on first use, under a lock, in $(TB_REORDER_BUILD)/<set>). TB_REORDER_RTL_F names
# the unit's file list (default the product's); a planted-bug copy is run by pointing it, and
# TB_REORDER_BUILD, at the copy.
TB_REORDER_BUILD ?= $(BUILD)/tb-reorder
TB_REORDER_RTL_F ?= rtl/reorder/reorder.f
# Extra Verilator flags of a build (empty for the suite).
TB_REORDER_XFLAGS ?=
TB_REORDER_CHK := dv/checkers/vtm_out_reorder_chk.sv dv/checkers/vtm_out_reorder_bind.sv
TB_REORDER_TB := dv/tests/reorder/tb_out_reorder.sv
TB_REORDER_SRC = -f $(PKG_F) -f rtl/common/common.f -f $(TB_REORDER_RTL_F) \
  -f dv/common/common_chk.f $(TB_REORDER_CHK) $(TB_REORDER_TB)
TB_REORDER_DEPS = $(wildcard rtl/pkg/*.sv rtl/common/*.sv $(dir $(TB_REORDER_RTL_F))*.sv \
  $(TB_REORDER_RTL_F) dv/common/*.sv dv/checkers/vtm_out_reorder_*.sv dv/tests/reorder/*) \
  dv/mk/tb_reorder.mk

# tb_reorder_build: $(1) parameter set, $(2) its parameters (-G...). A missing checker or
# testbench file fails the build (no test runs without the checker bound).
define tb_reorder_build
$(TB_REORDER_BUILD)/$(1)/Vtb_out_reorder: $$(TB_REORDER_DEPS)
	@mkdir -p $(TB_REORDER_BUILD)/$(1)
	@for f in $(TB_REORDER_CHK) $(TB_REORDER_TB) $(TB_REORDER_RTL_F); do \
	  test -f $$$$f || { echo "tb_reorder: $$$$f missing"; exit 1; }; done
	@echo "build tb_out_reorder ($(1)): $(TB_REORDER_RTL_F) $(2)," \
	  "log $(TB_REORDER_BUILD)/$(1)/build.log"
	@$(VERILATOR) $(VL_SIM_FLAGS) --build-jobs 2 $(TB_REORDER_XFLAGS) \
	  -Mdir $(TB_REORDER_BUILD)/$(1) --top-module tb_out_reorder -o Vtb_out_reorder $(2) \
	  $(TB_REORDER_SRC) >$(TB_REORDER_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 30 $(TB_REORDER_BUILD)/$(1)/build.log; rm -f $$@; exit 1; }
endef

$(eval $(call tb_reorder_build,mc,-GNUM_LANES=4 -GDEPTH=128))
$(eval $(call tb_reorder_build,d4,-GNUM_LANES=4 -GDEPTH=4))
$(eval $(call tb_reorder_build,tc,-GNUM_LANES=1 -GDEPTH=16))
TEST_BUILDS += $(TB_REORDER_BUILD)/mc/Vtb_out_reorder $(TB_REORDER_BUILD)/d4/Vtb_out_reorder \
  $(TB_REORDER_BUILD)/tc/Vtb_out_reorder

# tb_reorder_test: $(1) test name, $(2) parameter set, $(3) +TEST name, $(4) seed, $(5) cycle
# watchdog. The simulator's exit status counts: an assertion that stops the run fails the test.
define tb_reorder_test
TESTS += $(1)
.PHONY: run-$(1)
run-$(1):
	@mkdir -p $(TB_REORDER_BUILD)/$(2)
	@flock $(TB_REORDER_BUILD)/$(2).lock $(MAKE) --no-print-directory \
	  $(TB_REORDER_BUILD)/$(2)/Vtb_out_reorder || { echo "TEST FAILED (build)"; exit 1; }
	@echo "run $(1): set $(2), +TEST=$(3), seed $(4), watchdog $(5) cycles"
	@$(TB_REORDER_BUILD)/$(2)/Vtb_out_reorder +verilator+rand+reset+2 \
	  $(call vl_cov_run,$(strip $(1))) +verilator+seed+$(4) \
	  +TEST=$(3) +SEED=$(4) +WATCHDOG=$(5) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

# Test names, seeds (macro cell, DEPTH 4, test chip) and cycle watchdogs.
TB_REORDER_TESTS := random:401:411:421:400000 window:402:412:422:100000 \
  kill:403:413:423:200000 reset:404:414:424:200000 wrap:405:415:425:400000
tb_reorder_w = $(word $(2),$(subst :, ,$(1)))
# tb_reorder_set: $(1) test name prefix, $(2) parameter set, $(3) field of its seed.
tb_reorder_one = $(call tb_reorder_test,$(1)$(call tb_reorder_w,$(4),1),$(2),$(call \
  tb_reorder_w,$(4),1),$(call tb_reorder_w,$(4),$(3)),$(call tb_reorder_w,$(4),5))
tb_reorder_set = $(foreach t,$(TB_REORDER_TESTS),$(eval $(call tb_reorder_one,$(1),$(2),$(3),$(t))))
$(call tb_reorder_set,tb_reorder_,mc,2)
$(call tb_reorder_set,tb_reorder_d4_,d4,3)
$(call tb_reorder_set,tb_reorder_tc_,tc,4)
