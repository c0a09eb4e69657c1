# Unit testbench of the job manager's token bucket (dv/tests/jobmgr/tb_jm_bucket.sv):
# vtm_jm_bw_bucket alone, its configuration, offered items and takes driven directly, every
# output compared in every cycle with a timed model and an ideal bucket written from the
# register map (dv/tests/jobmgr/tb_jm_bucket_model.svh), with the bucket's bound checker.
#   make run-tb_jm_bucket_<test>      AXI_DW 128 (macro cell)
#   make run-tb_jm_bucket_tc_<test>   AXI_DW 64 (test chip)
# Tests: rates, burst, change, wrap, reset, random. One simulator build per bus width (under a
# lock, in $(TB_JMB_BUILD)/<set>), shared by its tests. TB_JMB_RTL_DIR names the folder of the
# unit's files (default rtl/jobmgr); a planted-bug copy is run by pointing it, and
# TB_JMB_BUILD, at the copy.
TB_JMB_BUILD ?= $(BUILD)/tb-jm-bucket
TB_JMB_RTL_DIR ?= rtl/jobmgr
TB_JMB_CHK := dv/checkers/vtm_job_mgr_bw_chk.sv
TB_JMB_TB := dv/tests/jobmgr/tb_jm_bucket.sv
TB_JMB_RTL = $(TB_JMB_RTL_DIR)/vtm_jm_pkg.sv $(TB_JMB_RTL_DIR)/vtm_jm_bw_bucket.sv
TB_JMB_DEPS = $(wildcard rtl/pkg/*.sv $(TB_JMB_RTL) $(TB_JMB_CHK) dv/tests/jobmgr/tb_jm_bucket*) \
  dv/mk/tb_jm_bucket.mk

# tb_jmb_build: $(1) set, $(2) AXI_DW. A missing checker or testbench file fails the build.
define tb_jmb_build
$(TB_JMB_BUILD)/$(1)/Vtb_jm_bucket: $$(TB_JMB_DEPS)
	@mkdir -p $(TB_JMB_BUILD)/$(1)
	@for f in $(TB_JMB_RTL) $(TB_JMB_CHK) $(TB_JMB_TB); do \
	  test -f $$$$f || { echo "tb_jm_bucket: $$$$f missing"; exit 1; }; done
	@echo "build tb_jm_bucket ($(1)): $(TB_JMB_RTL_DIR) AXI_DW $(2)," \
	  "log $(TB_JMB_BUILD)/$(1)/build.log"
	@$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Mdir $(TB_JMB_BUILD)/$(1) --top-module tb_jm_bucket \
	  -o Vtb_jm_bucket -GAXI_DW=$(2) -f $(PKG_F) $(TB_JMB_RTL) $(TB_JMB_CHK) \
	  +incdir+dv/tests/jobmgr $(TB_JMB_TB) >$(TB_JMB_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 30 $(TB_JMB_BUILD)/$(1)/build.log; rm -f $$@; exit 1; }
endef

# tb_jmb_test: $(1) test name, $(2) set, $(3) +TEST name, $(4) seed. The simulator's exit
# status counts: an assertion that stops the run fails the test.
define tb_jmb_test
TESTS += $(1)
.PHONY: run-$(1)
run-$(1):
	@mkdir -p $(TB_JMB_BUILD)/$(2)
	@flock $(TB_JMB_BUILD)/$(2).lock $(MAKE) --no-print-directory \
	  $(TB_JMB_BUILD)/$(2)/Vtb_jm_bucket || { echo "TEST FAILED (build)"; exit 1; }
	@echo "run $(1): set $(2), +TEST=$(3), seed $(4)"
	@$(TB_JMB_BUILD)/$(2)/Vtb_jm_bucket +verilator+rand+reset+2 +verilator+seed+$(4) \
	  $(call vl_cov_run,$(strip $(1))) \
	  +TEST=$(3) +SEED=$(4) +WATCHDOG=5000000 || { echo "TEST FAILED (simulator exit status)"; \
	  exit 1; }
endef

$(eval $(call tb_jmb_build,mc,128))
$(eval $(call tb_jmb_build,tc,64))
TEST_BUILDS += $(TB_JMB_BUILD)/mc/Vtb_jm_bucket $(TB_JMB_BUILD)/tc/Vtb_jm_bucket
# Test names and seeds (macro cell, test chip).
TB_JMB_TESTS := rates:561:571 burst:562:572 change:563:573 wrap:564:574 reset:565:575 \
  random:566:576
tb_jmb_w = $(word $(2),$(subst :, ,$(1)))
tb_jmb_one = $(eval $(call tb_jmb_test,tb_jm_bucket$(2)_$(call tb_jmb_w,$(1),1),$(3),$(call \
  tb_jmb_w,$(1),1),$(call tb_jmb_w,$(1),$(4))))
$(foreach t,$(TB_JMB_TESTS),$(call tb_jmb_one,$(t),,mc,2))
$(foreach t,$(TB_JMB_TESTS),$(call tb_jmb_one,$(t),_tc,tc,3))
