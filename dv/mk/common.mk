# rtl/common cells: lint and elaboration tops, self-checking tests and formal proofs.
# Everything builds in $(BUILD)/common. COMMON_RTL_F names the design file list of the tests
# (default: the product list); a planted-bug copy is run by pointing it at a list of that copy.

COMMON_BUILD := $(BUILD)/common
COMMON_RTL_F ?= $(RTL_F)
COMMON_CHK_F := dv/common/common_chk.f
COMMON_TB_DIR := dv/tests/common
COMMON_CELLS := vtm_sync_2ff vtm_rst_sync vtm_clk_gate vtm_ram_1p vtm_ram_1r1w vtm_ram_1r1w_wm \
  vtm_pipe_reg vtm_skid vtm_fifo vtm_fifo_ram vtm_credit_cnt vtm_rr_arb vtm_wrr_arb \
  vtm_cdc_handshake

# The cell testbenches are compiled with -Os instead of the suite's -O1: measured on three of them
# (common_fifo_d5, common_cdc_slow_dst, common_wrr_arb_n4, machine shared, load about 5) build
# and run took 16 to 18 s instead of 21 s, the runs 0.03 to 0.05 s either way; -O0 built in 15 to
# 16 s but ran 5 to 9 times slower. Verilator's run-time library was most of such a build (16.7
# of 20 CPU seconds for common_fifo_d1 at -Os): it is compiled once, at -O0, for all cell tests
# ($(COMMON_RT), from the sync_2ff testbench, with the options of every cell test), and each
# test's build takes a copy of those objects instead of compiling its own. Verilator runs
# without its build step (--cc --exe --main) and the test's rule runs the C++ build.
COMMON_VL_FLAGS = --cc --exe --main $(VL_SIM_BASE)
COMMON_MAKE_OPT := OPT_FAST=-Os OPT_SLOW=-O0 OPT_GLOBAL=-O0
COMMON_RT := $(COMMON_BUILD)/rt
COMMON_RT_TB := tb_vtm_sync_2ff

LINT_TOPS += $(COMMON_CELLS)
ELAB_TOPS += $(COMMON_CELLS)

# The run-time objects (verilated*.o); rebuilt when the build options here change.
$(COMMON_RT)/rt.done: Makefile dv/mk/common.mk
	@mkdir -p $(COMMON_RT)
	@rm -f $(COMMON_RT)/*.o $@
	@{ $(VERILATOR) $(COMMON_VL_FLAGS) -f $(COMMON_RTL_F) -f $(COMMON_CHK_F) \
	  $(COMMON_TB_DIR)/$(COMMON_RT_TB).sv --top-module $(COMMON_RT_TB) -Mdir $(COMMON_RT) -o Vrt \
	  && $(MAKE) --no-print-directory -C $(COMMON_RT) -f V$(COMMON_RT_TB).mk $(COMMON_MAKE_OPT); } \
	  >$(COMMON_RT)/build.log 2>&1 || { cat $(COMMON_RT)/build.log; exit 1; }
	@ls $(COMMON_RT)/verilated*.o >/dev/null || { echo "$(COMMON_RT): no run-time objects"; exit 1; }
	@touch $@
.PHONY: common-rt
common-rt:
	@mkdir -p $(COMMON_BUILD)
	@flock $(COMMON_BUILD)/rt.lock $(MAKE) --no-print-directory $(COMMON_RT)/rt.done
TEST_BUILDS += common-rt

# common_test: $(1) test name, $(2) testbench module (file $(2).sv), $(3) parameters (-G...),
# $(4) seed (stimulus seed SEED and Verilator's seed of the random initial state).
# The simulator's own exit status counts: an assertion that stops the run fails the test. The
# recipe lines are not echoed, so the log holds a verdict line only from the run itself. The
# copied run-time objects are made newer than the generated makefile, so that make takes them.
define common_test
TESTS += $(1)
.PHONY: run-$(1)
run-$(1):
	@mkdir -p $(COMMON_BUILD)/$(1)
	@echo "build $(1): $(COMMON_RTL_F), $(COMMON_TB_DIR)/$(2).sv $(3) seed $(4)"
	@{ $(VERILATOR) $(COMMON_VL_FLAGS) -f $(COMMON_RTL_F) -f $(COMMON_CHK_F) \
	  $(COMMON_TB_DIR)/$(2).sv --top-module $(2) $(3) -GSEED=$(4) \
	  -Mdir $(COMMON_BUILD)/$(1) -o V$(1) \
	  && $(MAKE) --no-print-directory common-rt \
	  && cp $(COMMON_RT)/verilated*.o $(COMMON_BUILD)/$(1)/ \
	  && touch $(COMMON_BUILD)/$(1)/verilated*.o \
	  && $(MAKE) --no-print-directory -C $(COMMON_BUILD)/$(1) -f V$(2).mk $(COMMON_MAKE_OPT); } \
	  >$(COMMON_BUILD)/$(1)/build.log 2>&1 \
	  || { cat $(COMMON_BUILD)/$(1)/build.log; echo "TEST FAILED (build)"; exit 1; }
	@$(COMMON_BUILD)/$(1)/V$(1) +verilator+rand+reset+2 \
	  $(call vl_cov_run,$(strip $(1))) +verilator+seed+$(4) \
	  || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

$(eval $(call common_test,common_fifo_d1,tb_vtm_fifo,-GDEPTH=1,11))
$(eval $(call common_test,common_fifo_d2,tb_vtm_fifo,-GDEPTH=2,12))
$(eval $(call common_test,common_fifo_d5,tb_vtm_fifo,-GDEPTH=5,13))
$(eval $(call common_test,common_fifo_ram_d5,tb_vtm_fifo_ram,-GDEPTH=5,14))
$(eval $(call common_test,common_fifo_ram_d6,tb_vtm_fifo_ram,-GDEPTH=6,15))
$(eval $(call common_test,common_fifo_ram_d8,tb_vtm_fifo_ram,-GDEPTH=8,16))
$(eval $(call common_test,common_fifo_ram_d24,tb_vtm_fifo_ram,-GDEPTH=24,17))
$(eval $(call common_test,common_skid,tb_vtm_skid,,21))
$(eval $(call common_test,common_pipe_reg,tb_vtm_pipe_reg,,22))
$(eval $(call common_test,common_rr_arb_n1,tb_vtm_rr_arb,-GN=1,31))
$(eval $(call common_test,common_rr_arb_n5,tb_vtm_rr_arb,-GN=5,32))
$(eval $(call common_test,common_wrr_arb_n3,tb_vtm_wrr_arb,-GN=3 -GWEIGHT_W=2,41))
$(eval $(call common_test,common_wrr_arb_n4,tb_vtm_wrr_arb,-GN=4 -GWEIGHT_W=4,42))
$(eval $(call common_test,common_credit_cnt_m4,tb_vtm_credit_cnt,-GMAX=4 -GINIT=4,51))
$(eval $(call common_test,common_credit_cnt_m5,tb_vtm_credit_cnt,-GMAX=5 -GINIT=2,52))
$(eval $(call common_test,common_cdc_slow_dst,tb_vtm_cdc_handshake,-GSRC_HALF=4 -GDST_HALF=6,61))
$(eval $(call common_test,common_cdc_fast_dst,tb_vtm_cdc_handshake,-GSRC_HALF=6 -GDST_HALF=2,62))
$(eval $(call common_test,common_sync_2ff,tb_vtm_sync_2ff,,71))
$(eval $(call common_test,common_rst_sync,tb_vtm_rst_sync,--timescale 1ns/10ps,72))
$(eval $(call common_test,common_ram_1p,tb_vtm_ram_1p,,81))
$(eval $(call common_test,common_ram_1r1w,tb_vtm_ram_1r1w,,82))
$(eval $(call common_test,common_ram_1r1w_wm_d48,tb_vtm_ram_1r1w_wm,-GDEPTH=48,84))
$(eval $(call common_test,common_ram_1r1w_wm_d7,tb_vtm_ram_1r1w_wm,-GDEPTH=7,85))
$(eval $(call common_test,common_clk_gate,tb_vtm_clk_gate,,83))

# Formal proofs (SymbiYosys, prove mode, smtbmc). common_formal: $(1) target suffix, $(2) sby file
# in dv/formal, $(3) its tasks. A task passes only with its PASS marker; a failed, undecided or
# crashed proof, or a missing task, fails the target. sby runs under a wall-clock limit of
# COMMON_FORMAL_LIMIT seconds (it was seen not to exit after a failing task when its tasks ran in
# parallel, dv/mk/formal_cells.mk); reaching the limit fails the target.
COMMON_FORMAL_LIMIT ?= 900
COMMON_FORMAL_DIR := $(abspath $(COMMON_BUILD))/formal
COMMON_FORMAL_SBY_DIR ?= dv/formal

define common_formal
FORMAL_TARGETS += formal-$(1)
.PHONY: formal-$(1)
formal-$(1):
	@rm -rf $(COMMON_FORMAL_DIR)/$(1) $(COMMON_FORMAL_DIR)/$(1)_*
	@mkdir -p $(COMMON_FORMAL_DIR)
	@cd $(COMMON_FORMAL_SBY_DIR) && TMPDIR=/tmp timeout $(COMMON_FORMAL_LIMIT) \
	  sby -f --prefix $(COMMON_FORMAL_DIR)/$(1) $(2) >$(COMMON_FORMAL_DIR)/$(1).log 2>&1; rc=$$$$?; \
	  grep -E 'DONE|failed|ERROR' $(COMMON_FORMAL_DIR)/$(1).log; \
	  for t in $(3); do \
	    test -f $(COMMON_FORMAL_DIR)/$(1)_$$$$t/PASS \
	      || { echo "formal-$(1): task $$$$t not proved, see $(1).log"; exit 1; }; \
	  done; \
	  test $$$$rc -eq 0 || { echo "formal-$(1): sby exit status $$$$rc"; exit 1; }; \
	  echo "formal-$(1): every task passed ($(3))"
endef

$(eval $(call common_formal,fifo,vtm_fifo.sby,d1 d2 d4 d5))
$(eval $(call common_formal,rr,vtm_rr_arb.sby,n2 n4 n5))
$(eval $(call common_formal,credit,vtm_credit_cnt.sby,m4 m5))

.PHONY: formal
formal: formal-fifo formal-rr formal-credit
