# Unit test of the coarse clock-gate controller (rtl/top/vtm_cg_ctrl.sv with the behavioural
# rtl/common/vtm_clk_gate.sv): dv/tests/cg/tb_cg_ctrl.sv, fixed seed.
#   make run-tb_cg_ctrl
# TB_CG_RTL names the design files; a planted-bug copy is run by pointing it at the copy's files
# and TB_CG_BUILD at a folder of its own.
TB_CG_BUILD ?= $(BUILD)/tb-cg
TB_CG_RTL ?= rtl/common/vtm_clk_gate.sv rtl/top/vtm_cg_ctrl.sv

$(TB_CG_BUILD)/Vtb_cg_ctrl: $(TB_CG_RTL) dv/tests/cg/tb_cg_ctrl.sv dv/mk/tb_cg.mk
	@mkdir -p $(TB_CG_BUILD)
	@$(VERILATOR) $(VL_SIM_FLAGS) -j 2 $(TB_CG_RTL) dv/tests/cg/tb_cg_ctrl.sv \
	  --top-module tb_cg_ctrl -Mdir $(TB_CG_BUILD) -o Vtb_cg_ctrl >$(TB_CG_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(TB_CG_BUILD)/build.log; echo "build of tb_cg_ctrl failed"; exit 1; }

TESTS += tb_cg_ctrl
.PHONY: run-tb_cg_ctrl
run-tb_cg_ctrl:
	@$(MAKE) --no-print-directory $(TB_CG_BUILD)/Vtb_cg_ctrl \
	  || { echo "TEST FAILED (build)"; exit 1; }
	@$(TB_CG_BUILD)/Vtb_cg_ctrl +SEED=601 +verilator+seed+601 +verilator+rand+reset+2 \
	  $(call vl_cov_run,tb_cg_ctrl) \
	  || { echo "TEST FAILED (simulator exit status)"; exit 1; }
