# Unit testbenches of the debug unit's counter bank and trace (dv/tests/dbg): vtm_dbg_cnt and
# vtm_dbg_trace alone, their window requests, increments and events driven directly, every
# answer and output compared in every cycle with a reference model written from the register
# map (dv/tests/dbg/dbg_cnt_model.svh, dbg_trace_model.svh), the rtl/common cells' checkers bound.
# Every testbench includes the shared driver frame dv/tests/dbg/dbg_tb_drv.svh.
#   make run-tb_dbg_cnt_<test>       NUM_QR 2, NUM_LANES 4, NUM_RINGS 8 (macro cell)
#   make run-tb_dbg_cnt_tc_<test>    NUM_QR 1, NUM_LANES 1, NUM_RINGS 2 (test chip)
#   make run-tb_dbg_trace_<test>     NCLS 11, NUM_RINGS 8, DEPTH 2048 (macro cell with THROTTLE)
#   make run-tb_dbg_trace_tc_<test>  NCLS 9, NUM_RINGS 2, DEPTH 64 (test chip with THROTTLE)
#   make run-tb_dbg_trace_d8_<test>  NCLS 5, NUM_RINGS 3, DEPTH 8 (small depth: many fills)
#   make run-tb_dbg_trace_sat        NCLS 32, NUM_RINGS 8, DEPTH 4: TRACE_DROPPED saturates
#   make run-tb_dbg_evt_<test>       vtm_dbg_evt, NUM_QR 2, NUM_LANES 4, NUM_RINGS 8
#   make run-tb_dbg_evt_tc_<test>    vtm_dbg_evt, NUM_QR 1, NUM_LANES 1, NUM_RINGS 2
#   make run-tb_dbg_cap_<test>       vtm_dbg_cap, NUM_LANES 4, K_MAX 16 (macro cell)
#   make run-tb_dbg_cap_tc_<test>    vtm_dbg_cap, NUM_LANES 1, K_MAX 4 (test chip)
#   make run-tb_dbg_unit_random      vtm_dbg whole, macro-cell parameters (AXI_DW 128, 2048)
#   make run-tb_dbg_unit_tc_random   vtm_dbg whole, test-chip parameters (AXI_DW 64, 64)
# One simulator build per parameter set (under a lock, in $(TB_DBG_BUILD)/<set>), shared by its
# tests. TB_DBG_RTL_DIR names the folder of the unit's files (default rtl/dbg); a planted-bug
# copy is run by pointing it, and TB_DBG_BUILD, at the copy.
TB_DBG_BUILD ?= $(BUILD)/tb-dbg
TB_DBG_RTL_DIR ?= rtl/dbg
TB_DBG_VL_EXTRA ?=
TB_DBG_VL_FLAGS = -j 2 $(TB_DBG_VL_EXTRA)
TB_DBG_RTL = rtl/regs/vtm_regs_pkg.sv $(TB_DBG_RTL_DIR)/vtm_dbg_pkg.sv
TB_DBG_DEPS = $(wildcard rtl/pkg/*.sv rtl/common/*.sv rtl/regs/vtm_regs_pkg.sv \
  $(TB_DBG_RTL_DIR)/*.sv dv/common/*.sv dv/tests/dbg/*) dv/mk/tb_dbg.mk
# The packages that vtm_dbg_evt (the replay's latency) and vtm_dbg_cap (lane types) import.
TB_DBG_EVT_PKGS = rtl/qr/vtm_qr_pkg.sv rtl/replay/vtm_rep_pkg.sv
TB_DBG_CAP_PKGS = rtl/lane/vtm_lane_pkg.sv rtl/lane/vtm_dp_pkg.sv rtl/lane/vtm_llr_pkg.sv

# tb_dbg_build: $(1) parameter set, $(2) testbench, $(3) unit files (in TB_DBG_RTL_DIR), $(4)
# parameters (-G...), $(5) further packages the unit imports.
# The rtl/common checkers are bound in every build.
define tb_dbg_build
$(TB_DBG_BUILD)/$(1)/V$(2): $$(TB_DBG_DEPS) $(5)
	@mkdir -p $(TB_DBG_BUILD)/$(1)
	@for f in $(TB_DBG_RTL) $(5) $(addprefix $(TB_DBG_RTL_DIR)/,$(3)) dv/tests/dbg/$(2).sv; do \
	  test -f $$$$f || { echo "tb_dbg: $$$$f missing"; exit 1; }; done
	@echo "build $(2) ($(1)): $(TB_DBG_RTL_DIR)/$(3) $(4), log $(TB_DBG_BUILD)/$(1)/build.log"
	@$(VERILATOR) $(VL_SIM_FLAGS) $(TB_DBG_VL_FLAGS) -Mdir $(TB_DBG_BUILD)/$(1) \
	  --top-module $(2) -o V$(2) $(4) -f $(PKG_F) -f rtl/common/common.f $(TB_DBG_RTL) \
	  $(5) $(addprefix $(TB_DBG_RTL_DIR)/,$(3)) -f dv/common/common_chk.f +incdir+dv/tests/dbg \
	  dv/tests/dbg/$(2).sv >$(TB_DBG_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 30 $(TB_DBG_BUILD)/$(1)/build.log; rm -f $$@; exit 1; }
endef

# tb_dbg_test: $(1) test name, $(2) parameter set, $(3) testbench, $(4) +TEST name, $(5) seed,
# $(6) cycle watchdog. The simulator's exit status counts: an assertion that stops the run fails
# the test.
define tb_dbg_test
TESTS += $(1)
.PHONY: run-$(1)
run-$(1):
	@mkdir -p $(TB_DBG_BUILD)/$(2)
	@flock $(TB_DBG_BUILD)/$(2).lock $(MAKE) --no-print-directory \
	  $(TB_DBG_BUILD)/$(2)/V$(3) || { echo "TEST FAILED (build)"; exit 1; }
	@echo "run $(1): set $(2), +TEST=$(4), seed $(5), watchdog $(6) cycles"
	@$(TB_DBG_BUILD)/$(2)/V$(3) +verilator+rand+reset+2 +verilator+seed+$(5) \
	  $(call vl_cov_run,$(strip $(1))) \
	  +TEST=$(4) +SEED=$(5) +WATCHDOG=$(6) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

tb_dbg_w = $(word $(2),$(subst :, ,$(1)))

# Counter bank: test name:macro-cell seed:test-chip seed:watchdog.
$(eval $(call tb_dbg_build,cnt,tb_dbg_cnt,vtm_dbg_cnt.sv,-GNUM_QR=2 -GNUM_LANES=4 -GNUM_RINGS=8))
$(eval $(call tb_dbg_build,cnt_tc,tb_dbg_cnt,vtm_dbg_cnt.sv,-GNUM_QR=1 -GNUM_LANES=1 -GNUM_RINGS=2))
TEST_BUILDS += $(TB_DBG_BUILD)/cnt/Vtb_dbg_cnt $(TB_DBG_BUILD)/cnt_tc/Vtb_dbg_cnt
TB_DBG_CNT_TESTS := map:501:511:200000 ovf:502:512:200000 random:503:513:1000000
# tb_dbg_one: $(1) name:seeds:watchdog, $(2) set suffix, $(3) seed field, $(4) testbench and
# test name prefix, $(5) watchdog field.
tb_dbg_n = $(call tb_dbg_w,$(1),1)
tb_dbg_one = $(eval $(call tb_dbg_test,$(4)$(2)_$(call tb_dbg_n,$(1)),$(6)$(2),$(4),$(call \
  tb_dbg_n,$(1)),$(call tb_dbg_w,$(1),$(3)),$(call tb_dbg_w,$(1),$(5))))
tb_dbg_cnt_one = $(call tb_dbg_one,$(1),$(2),$(3),tb_dbg_cnt,4,cnt)
$(foreach t,$(TB_DBG_CNT_TESTS),$(call tb_dbg_cnt_one,$(t),,2))
$(foreach t,$(TB_DBG_CNT_TESTS),$(call tb_dbg_cnt_one,$(t),_tc,3))

# Trace: test name:macro-cell seed:test-chip seed:small-depth seed:watchdog; the saturation
# test on its own set.
tb_dbg_trc_build = $(eval $(call tb_dbg_build,$(1),tb_dbg_trace,vtm_dbg_trace.sv,$(2)))
$(call tb_dbg_trc_build,trace,-GNCLS=11 -GNUM_RINGS=8 -GDEPTH=2048)
$(call tb_dbg_trc_build,trace_tc,-GNCLS=9 -GNUM_RINGS=2 -GDEPTH=64)
$(call tb_dbg_trc_build,trace_d8,-GNCLS=5 -GNUM_RINGS=3 -GDEPTH=8)
$(call tb_dbg_trc_build,trace_sat,-GNCLS=32 -GNUM_RINGS=8 -GDEPTH=4)
TEST_BUILDS += $(TB_DBG_BUILD)/trace/Vtb_dbg_trace $(TB_DBG_BUILD)/trace_tc/Vtb_dbg_trace \
  $(TB_DBG_BUILD)/trace_d8/Vtb_dbg_trace
TB_DBG_TRACE_TESTS := queue:521:531:541:2000000 stop:522:532:542:2000000 \
  wrap:523:533:543:2000000 filter:524:534:544:2000000 random:525:535:545:2000000
tb_dbg_trace_one = $(call tb_dbg_one,$(1),$(2),$(3),tb_dbg_trace,5,trace)
$(foreach t,$(TB_DBG_TRACE_TESTS),$(call tb_dbg_trace_one,$(t),,2))
$(foreach t,$(TB_DBG_TRACE_TESTS),$(call tb_dbg_trace_one,$(t),_tc,3))
$(foreach t,$(TB_DBG_TRACE_TESTS),$(call tb_dbg_trace_one,$(t),_d8,4))
$(eval $(call tb_dbg_test,tb_dbg_trace_sat,trace_sat,tb_dbg_trace,sat,551,20000000))
# The saturation test is not in make test: it runs 17.8 million cycles (1,773 s with its build at a
# machine load of about 16), beyond the CI time; make run-tb_dbg_trace_sat runs it. Listed in
# doc/known-issues.rst.
TESTS := $(filter-out tb_dbg_trace_sat,$(TESTS))

# Counter events: test name:macro-cell seed:test-chip seed:watchdog.
$(eval $(call tb_dbg_build,evt,tb_dbg_evt,vtm_dbg_evt.sv,-GNUM_QR=2 -GNUM_LANES=4 \
  -GNUM_RINGS=8,$(TB_DBG_EVT_PKGS)))
$(eval $(call tb_dbg_build,evt_tc,tb_dbg_evt,vtm_dbg_evt.sv,-GNUM_QR=1 -GNUM_LANES=1 \
  -GNUM_RINGS=2,$(TB_DBG_EVT_PKGS)))
TEST_BUILDS += $(TB_DBG_BUILD)/evt/Vtb_dbg_evt $(TB_DBG_BUILD)/evt_tc/Vtb_dbg_evt
TB_DBG_EVT_TESTS := phases:561:571:100000 random:562:572:400000
tb_dbg_evt_one = $(call tb_dbg_one,$(1),$(2),$(3),tb_dbg_evt,4,evt)
$(foreach t,$(TB_DBG_EVT_TESTS),$(call tb_dbg_evt_one,$(t),,2))
$(foreach t,$(TB_DBG_EVT_TESTS),$(call tb_dbg_evt_one,$(t),_tc,3))

# Capture: test name:macro-cell seed:test-chip seed:watchdog. The reset test compares the
# register map's reset values of CAP_PARAMS, CAP_COUNTS and CAP_SEQ (0) before any capture.
$(eval $(call tb_dbg_build,cap,tb_dbg_cap,vtm_dbg_cap.sv,-GNUM_LANES=4 -GK_MAX=16,\
  $(TB_DBG_CAP_PKGS)))
$(eval $(call tb_dbg_build,cap_tc,tb_dbg_cap,vtm_dbg_cap.sv,-GNUM_LANES=1 -GK_MAX=4,\
  $(TB_DBG_CAP_PKGS)))
TEST_BUILDS += $(TB_DBG_BUILD)/cap/Vtb_dbg_cap $(TB_DBG_BUILD)/cap_tc/Vtb_dbg_cap
TB_DBG_CAP_TESTS := directed:581:591:100000 random:582:592:1000000 reset:583:593:10000
tb_dbg_cap_one = $(call tb_dbg_one,$(1),$(2),$(3),tb_dbg_cap,4,cap)
$(foreach t,$(TB_DBG_CAP_TESTS),$(call tb_dbg_cap_one,$(t),,2))
$(foreach t,$(TB_DBG_CAP_TESTS),$(call tb_dbg_cap_one,$(t),_tc,3))

# The whole unit: its five files, every package they import, and the unit's bound checker.
TB_DBG_UNIT_FILES = vtm_dbg_evt.sv vtm_dbg_cnt.sv vtm_dbg_trace.sv vtm_dbg_cap.sv vtm_dbg.sv
TB_DBG_UNIT_PKGS = $(TB_DBG_EVT_PKGS) $(TB_DBG_CAP_PKGS) rtl/jobmgr/vtm_jm_pkg.sv \
  dv/checkers/vtm_dbg_chk.sv dv/checkers/vtm_dbg_bind.sv
$(eval $(call tb_dbg_build,unit,tb_dbg_unit,$(TB_DBG_UNIT_FILES),-GNUM_QR=2 -GNUM_LANES=4 \
  -GNUM_RINGS=8 -GK_MAX=16 -GAXI_DW=128 -GTRACE_DEPTH=2048,$(TB_DBG_UNIT_PKGS)))
$(eval $(call tb_dbg_build,unit_tc,tb_dbg_unit,$(TB_DBG_UNIT_FILES),-GNUM_QR=1 -GNUM_LANES=1 \
  -GNUM_RINGS=2 -GK_MAX=4 -GAXI_DW=64 -GTRACE_DEPTH=64,$(TB_DBG_UNIT_PKGS)))
TEST_BUILDS += $(TB_DBG_BUILD)/unit/Vtb_dbg_unit $(TB_DBG_BUILD)/unit_tc/Vtb_dbg_unit
$(eval $(call tb_dbg_test,tb_dbg_unit_random,unit,tb_dbg_unit,random,601,400000))
$(eval $(call tb_dbg_test,tb_dbg_unit_tc_random,unit_tc,tb_dbg_unit,random,611,400000))
