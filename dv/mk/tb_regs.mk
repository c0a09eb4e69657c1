# Unit testbench of the APB crossing and the register file (dv/tests/regs): vtm_apb_cdc feeding
# vtm_regs in two clock domains, an APB4 requester, the job manager's ring state and events
# driven on the core side, and a reference model of the register map (regs_model) that checks
# every response and every core-side output each core cycle.
#   make run-tb_regs_<name>        macro-cell parameters (8 rings)
#   make run-tb_regs_<name>_tc     test-chip parameters (2 rings)
# Clocks: the specification's 100 MHz APB and 500 MHz core unless the name says otherwise:
# _fastapb APB 333 MHz and core 192 MHz (APB faster than core), _odd APB 135 MHz and core
# 455 MHz (a ratio of 3.36 with a phase offset).
# Each builds with Verilator (once per parameter set, under a lock) and runs the test with its
# fixed seed. The design list is the product list; a planted-bug copy is run by pointing
# TB_REGS_RTL_F at a list of that copy and TB_REGS_BUILD at a build folder of its own.
TB_REGS_BUILD ?= $(BUILD)/tb-regs
TB_REGS_RTL_F ?= $(RTL_F)
TB_REGS_VL_EXTRA ?=
TB_REGS_VL_FLAGS = -j 2 --timescale 1ps/1ps $(TB_REGS_VL_EXTRA)
# Bound checkers of the two units (each file holds its bind); a test fails without them.
TB_REGS_CHK := $(wildcard dv/checkers/vtm_apb_cdc_chk.sv dv/checkers/vtm_regs_chk.sv)

TB_REGS_SRC := -f $(TB_REGS_RTL_F) -f dv/common/common_chk.f $(TB_REGS_CHK) \
  -f dv/tests/regs/tb_regs.f --top-module tb_regs
TB_REGS_MACRO := -GNUM_QR=2 -GNUM_LANES=4 -GK_MAX=16 -GMOD_MAX=3 -GNUM_RINGS=8 -GAXI_DW=128 \
  -GTRACE_DEPTH=2048 -GREORDER_DEPTH=128
TB_REGS_TC := -GNUM_QR=1 -GNUM_LANES=1 -GK_MAX=4 -GMOD_MAX=2 -GNUM_RINGS=2 -GAXI_DW=64 \
  -GTRACE_DEPTH=64 -GREORDER_DEPTH=16

# tb_regs_bin: $(1) build name, $(2) parameters.
define tb_regs_bin
.PHONY: tb-regs-build-$(1)
tb-regs-build-$(1):
	@mkdir -p $(TB_REGS_BUILD)/$(1)
	@flock $(TB_REGS_BUILD)/$(1).lock $(VERILATOR) $(VL_SIM_FLAGS) $(TB_REGS_VL_FLAGS) \
	  $(TB_REGS_SRC) $(2) -Mdir $(TB_REGS_BUILD)/$(1) -o V$(1) \
	  >$(TB_REGS_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 60 $(TB_REGS_BUILD)/$(1)/build.log; echo "build of $(1) failed"; exit 1; }
endef

# tb_regs_sim: $(1) test name, $(2) build name, $(3) test of the testbench (+TEST=), $(4) seed,
# $(5) clock plusargs. The simulator's own exit status counts: an assertion that stops the run
# fails the test.
define tb_regs_sim
TESTS += $(1)
.PHONY: run-$(1)
run-$(1):
	@test "$(words $(TB_REGS_CHK))" = 2 || { echo "$(1): bound checkers of vtm_apb_cdc and \
	  vtm_regs missing"; echo "TEST FAILED (checker missing)"; exit 1; }
	@echo "build $(2) for $(1)"
	@$(MAKE) --no-print-directory tb-regs-build-$(2) \
	  || { echo "$(1): build failed"; echo "TEST FAILED (build)"; exit 1; }
	@$(TB_REGS_BUILD)/$(2)/V$(2) +TEST=$(3) +SEED=$(4) $(5) +verilator+rand+reset+2 \
	  $(call vl_cov_run,$(strip $(1))) \
	  +verilator+seed+$(4) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

$(eval $(call tb_regs_bin,regs_macro,$(TB_REGS_MACRO)))
$(eval $(call tb_regs_bin,regs_tc,$(TB_REGS_TC)))
TEST_BUILDS += tb-regs-build-regs_macro tb-regs-build-regs_tc

TB_REGS_SPEC := +PCLK_HALF_PS=5000 +CLK_HALF_PS=1000 +PCLK_PHASE_PS=300
TB_REGS_FAST := +PCLK_HALF_PS=1500 +CLK_HALF_PS=2600 +PCLK_PHASE_PS=700
TB_REGS_ODD := +PCLK_HALF_PS=3700 +CLK_HALF_PS=1100 +PCLK_PHASE_PS=1230

$(eval $(call tb_regs_sim,tb_regs_map,regs_macro,regs_map,401,$(TB_REGS_SPEC)))
$(eval $(call tb_regs_sim,tb_regs_map_tc,regs_tc,regs_map,402,$(TB_REGS_SPEC)))
$(eval $(call tb_regs_sim,tb_regs_map_fastapb,regs_macro,regs_map,403,$(TB_REGS_FAST)))
$(eval $(call tb_regs_sim,tb_regs_random,regs_macro,regs_random,411,$(TB_REGS_SPEC)))
$(eval $(call tb_regs_sim,tb_regs_random_fastapb,regs_macro,regs_random,412,$(TB_REGS_FAST)))
$(eval $(call tb_regs_sim,tb_regs_random_odd,regs_macro,regs_random,413,$(TB_REGS_ODD)))
$(eval $(call tb_regs_sim,tb_regs_random_tc,regs_tc,regs_random,414,$(TB_REGS_ODD)))
$(eval $(call tb_regs_sim,tb_regs_reset,regs_macro,regs_reset,421,$(TB_REGS_SPEC)))
$(eval $(call tb_regs_sim,tb_regs_reset_fastapb,regs_macro,regs_reset,422,$(TB_REGS_FAST)))
$(eval $(call tb_regs_sim,tb_regs_reset_tc,regs_tc,regs_reset,423,$(TB_REGS_ODD)))
$(eval $(call tb_regs_sim,tb_regs_ctrl_start,regs_macro,regs_ctrl_start,431,$(TB_REGS_SPEC)))
$(eval $(call tb_regs_sim,tb_regs_ctrl_start_fastapb,regs_macro,regs_ctrl_start,432,\
  $(TB_REGS_FAST)))
$(eval $(call tb_regs_sim,tb_regs_ctrl_start_tc,regs_tc,regs_ctrl_start,433,$(TB_REGS_ODD)))
