# Unit testbench of the read DMA (dv/tests/rddma): class-based environment with its own AXI4
# read subordinate and memory, a reference model of the bursts and of every output beat, and
# the unit's bound checker (vtm_rd_dma_chk).
#   make run-tb_rddma_<name>        AXI_DW 128, NUM_QR 2 (macro-cell)
#   make run-tb_rddma_<name>_dw64   AXI_DW 64, NUM_QR 1 (test chip)
# Each builds with Verilator (once per parameter set, under a lock so that parallel tests share
# the build) and runs the test with its fixed seed. The design list is the product list; a
# planted-bug copy is run by pointing TB_RDDMA_RTL_F at a list of that copy and
# TB_RDDMA_BUILD at a build folder of its own.
TB_RDDMA_BUILD ?= $(BUILD)/tb-rddma
TB_RDDMA_RTL_F ?= $(RTL_F)
# Extra Verilator options of these builds only; the C++ build uses at most two jobs.
TB_RDDMA_VL_EXTRA ?=
TB_RDDMA_VL_FLAGS = -j 2 $(TB_RDDMA_VL_EXTRA)
# Bound checker of the unit; a test fails without it.
TB_RDDMA_CHK := $(wildcard dv/checkers/vtm_rd_dma_chk.sv dv/checkers/vtm_rd_dma_bind.sv)

# tb_rddma_bin: $(1) build name, $(2) Verilator sources and options. Target
# tb-rddma-build-$(1) runs Verilator under the build's lock.
define tb_rddma_bin
.PHONY: tb-rddma-build-$(1)
tb-rddma-build-$(1):
	@mkdir -p $(TB_RDDMA_BUILD)/$(1)
	@flock $(TB_RDDMA_BUILD)/$(1).lock $(VERILATOR) $(VL_SIM_FLAGS) $(TB_RDDMA_VL_FLAGS) $(2) \
	  -Mdir $(TB_RDDMA_BUILD)/$(1) -o V$(1) >$(TB_RDDMA_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 60 $(TB_RDDMA_BUILD)/$(1)/build.log; echo "build of $(1) failed"; exit 1; }
endef

# tb_rddma_sim: $(1) test name (also the test the binary runs, +TEST=), $(2) build name, $(3)
# seed. The simulator's own exit status counts: an assertion that stops the run fails the
# test. Each test also has a cycle watchdog (+MAX_CYCLES, in the testbench top).
define tb_rddma_sim
.PHONY: run-$(1)
run-$(1):
	@test "$(words $(TB_RDDMA_CHK))" = 2 \
	  || { echo "$(1): checker of vtm_rd_dma missing"; echo "TEST FAILED (checker)"; exit 1; }
	@echo "build $(2) for $(1): $(TB_RDDMA_RTL_F)"
	@$(MAKE) --no-print-directory tb-rddma-build-$(2) \
	  || { echo "$(1): build failed"; echo "TEST FAILED (build)"; exit 1; }
	@$(TB_RDDMA_BUILD)/$(2)/V$(2) +TEST=$(1) +SEED=$(3) +verilator+rand+reset+2 \
	  $(call vl_cov_run,$(strip $(1))) \
	  +verilator+seed+$(3) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

TB_RDDMA_SRC := -f $(TB_RDDMA_RTL_F) -f dv/common/common_chk.f $(TB_RDDMA_CHK) \
  -f dv/tests/rddma/tb_rddma.f --top-module tb_rddma
$(eval $(call tb_rddma_bin,rddma_dw128,$(TB_RDDMA_SRC) -GAXI_DW=128 -GNUM_QR=2))
$(eval $(call tb_rddma_bin,rddma_dw64,$(TB_RDDMA_SRC) -GAXI_DW=64 -GNUM_QR=1))
TEST_BUILDS += tb-rddma-build-rddma_dw128 tb-rddma-build-rddma_dw64

# Test names and fixed seeds (AXI_DW 128, then 64).
TB_RDDMA_TESTS := random:401:411 axi:402:412 err:403:413 bp:404:414 reset:405:415
tb_rddma_w = $(word $(2),$(subst :, ,$(1)))
tb_rddma_n = tb_rddma_$(call tb_rddma_w,$(1),1)
# tb_rddma_pair: both builds' tests of one entry of TB_RDDMA_TESTS.
define tb_rddma_pair
$(call tb_rddma_sim,$(call tb_rddma_n,$(1)),rddma_dw128,$(call tb_rddma_w,$(1),2))
$(call tb_rddma_sim,$(call tb_rddma_n,$(1))_dw64,rddma_dw64,$(call tb_rddma_w,$(1),3))
endef
$(foreach t,$(TB_RDDMA_TESTS),$(eval $(call tb_rddma_pair,$(t))))
TB_RDDMA_ALL := $(foreach t,$(TB_RDDMA_TESTS),tb_rddma_$(call tb_rddma_w,$(t),1) \
  tb_rddma_$(call tb_rddma_w,$(t),1)_dw64)

# In TESTS: every test above; a failing one stays and is listed in dv/known_failures.txt with
# its reason.
TESTS += $(TB_RDDMA_ALL)
