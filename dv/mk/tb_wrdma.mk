# Unit testbench of the write DMA (dv/tests/wrdma): class-based environment with its own AXI4
# write subordinate, job-manager model and scoreboard (reference bytes from the memory-format
# chapter); the unit's checker vtm_wr_dma_chk is bound into every build.
#   make run-tb_wrdma_<name>        AXI_DW 128 (macro-cell)
#   make run-tb_wrdma_<name>_dw64   AXI_DW 64 (test chip)
# Each builds with Verilator (once per bus width, under a lock so that parallel tests share the
# build) and runs the test with its fixed seed. The design list is dv/tests/wrdma/tb_wrdma_rtl.f
# (package, rtl/common, rtl/wrdma); a planted-bug copy is run by pointing TB_WRDMA_RTL_F at a
# list of that copy and TB_WRDMA_BUILD at a build folder of its own.
TB_WRDMA_BUILD ?= $(BUILD)/tb-wrdma
TB_WRDMA_RTL_F ?= dv/tests/wrdma/tb_wrdma_rtl.f
# Extra Verilator options of these builds only; the C++ build uses at most two jobs.
TB_WRDMA_VL_EXTRA ?=
TB_WRDMA_VL_FLAGS = -j 2 --timescale 1ns/1ps $(TB_WRDMA_VL_EXTRA)
# Bound checker of the unit and its bind file; a test fails without them.
TB_WRDMA_CHK := $(wildcard dv/checkers/vtm_wr_dma_chk.sv dv/checkers/vtm_wr_dma_bind.sv)

# tb_wrdma_bin: $(1) build name, $(2) Verilator sources and options.
define tb_wrdma_bin
.PHONY: tb-wrdma-build-$(1)
tb-wrdma-build-$(1):
	@mkdir -p $(TB_WRDMA_BUILD)/$(1)
	@flock $(TB_WRDMA_BUILD)/$(1).lock $(VERILATOR) $(VL_SIM_FLAGS) $(TB_WRDMA_VL_FLAGS) $(2) \
	  -Mdir $(TB_WRDMA_BUILD)/$(1) -o V$(1) >$(TB_WRDMA_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 60 $(TB_WRDMA_BUILD)/$(1)/build.log; echo "build of $(1) failed"; exit 1; }
endef

# tb_wrdma_sim: $(1) test name (also the test the binary runs, +TEST=), $(2) build name, $(3)
# seed. The simulator's own exit status counts: an assertion that stops the run fails the
# test. Each test has a cycle watchdog (+MAX_CYCLES, in the testbench top).
define tb_wrdma_sim
.PHONY: run-$(1)
run-$(1):
	@test "$(words $(TB_WRDMA_CHK))" = 2 || { echo "$(1): checker or bind of vtm_wr_dma missing"; \
	  echo "TEST FAILED (checker missing)"; exit 1; }
	@echo "build $(2) for $(1): $(TB_WRDMA_RTL_F)"
	@$(MAKE) --no-print-directory tb-wrdma-build-$(2) \
	  || { echo "$(1): build failed"; echo "TEST FAILED (build)"; exit 1; }
	@$(TB_WRDMA_BUILD)/$(2)/V$(2) +TEST=$(1) +SEED=$(3) +verilator+rand+reset+2 \
	  $(call vl_cov_run,$(strip $(1))) \
	  +verilator+seed+$(3) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

TB_WRDMA_SRC := -f $(TB_WRDMA_RTL_F) -f dv/common/common_chk.f $(TB_WRDMA_CHK) \
  -f dv/tests/wrdma/tb_wrdma.f --top-module tb_wrdma

$(eval $(call tb_wrdma_bin,wrdma_dw128,$(TB_WRDMA_SRC) -GAXI_DW=128))
$(eval $(call tb_wrdma_bin,wrdma_dw64,$(TB_WRDMA_SRC) -GAXI_DW=64))
TEST_BUILDS += tb-wrdma-build-wrdma_dw128 tb-wrdma-build-wrdma_dw64

# Test names and fixed seeds (AXI_DW 128, then 64).
TB_WRDMA_TESTS := random:501:511 axi:502:512 status:503:513 kill:504:514 err:505:515 \
  bp:506:516 stream:507:517 idle:508:518
tb_wrdma_w = $(word $(2),$(subst :, ,$(1)))
tb_wrdma_n = tb_wrdma_$(call tb_wrdma_w,$(1),1)
# tb_wrdma_add: $(1) one entry of TB_WRDMA_TESTS (name:seed128:seed64).
tb_wrdma_add = $(eval $(call tb_wrdma_sim,$(call tb_wrdma_n,$(1)),wrdma_dw128,$(call \
  tb_wrdma_w,$(1),2)))$(eval $(call tb_wrdma_sim,$(call tb_wrdma_n,$(1))_dw64,wrdma_dw64,$(call \
  tb_wrdma_w,$(1),3)))
$(foreach t,$(TB_WRDMA_TESTS),$(call tb_wrdma_add,$(t)))
TB_WRDMA_ALL := $(foreach t,$(TB_WRDMA_TESTS),tb_wrdma_$(call tb_wrdma_w,$(t),1) \
  tb_wrdma_$(call tb_wrdma_w,$(t),1)_dw64)

# In TESTS: every test above (AXI_DW 128 and 64); a failing one stays and is listed in
# dv/known_failures.txt with its reason.
TESTS += $(TB_WRDMA_ALL)
.PHONY: tb-wrdma
tb-wrdma: $(addprefix run-,$(TB_WRDMA_ALL))
