# Unit testbench of the job manager (dv/tests/jobmgr): the unit with its bound checker, models of
# the read DMA, the tile buffers with the distributor and the write DMA, ring registers driven
# as the register file drives them, and a scoreboard with a reference model written from the
# specification (descriptor validation, tile list, fetch commands, completion, ring states).
#   make run-tb_jobmgr_<name>      macro-cell parameters (8 rings, 2 engines, 128-bit AXI)
#   make run-tb_jobmgr_<name>_tc   test-chip parameters (2 rings, 1 engine, K_MAX 4, 64-QAM,
#                                  64-bit AXI)
# Tests: desc (every descriptor validation rule and the read error, legal corners), ring (ring
# state table: enable, doorbell, drain, abort from each state, halts, errors of active jobs,
# single-step), ring_abort_end (ABORT written in the cycles in which a drain ends), wrr
# (weighted round-robin order of dispatched tiles), tiles (tile generation for directed and
# random job shapes), bw (bandwidth regulation: beats dispatched against the rate, a ring
# beside a throttled one, rate change, drain and abort of a throttled ring), starve (progress
# of a ring with multi-tile groups beside single-tile rings), recwait (a light ring among heavy
# rings whose groups take record entries while the entries are scarce: the dispatcher's wait
# bound, tiles and shares).
# Each build runs Verilator once per parameter set, under a lock so that parallel tests share it,
# and each test runs with its fixed seed and a cycle watchdog (+MAX_CYCLES, testbench top). The
# design list is dv/tests/jobmgr/tb_jobmgr_rtl.f; a planted-bug copy is run by pointing
# TB_JM_RTL_F at a list of that copy and TB_JM_BUILD at a build folder of its own.
TB_JM_BUILD ?= $(BUILD)/tb-jobmgr
TB_JM_RTL_F ?= dv/tests/jobmgr/tb_jobmgr_rtl.f
TB_JM_VL_EXTRA ?=
# C++ at -O0 throughout: measured on the macro-cell build at a machine load of about 12, the
# build took 187 s wall at the suite's -O1 and 38 s at -O0; each test then runs in under 1 s.
TB_JM_VL_FLAGS = -j 2 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 $(TB_JM_VL_EXTRA)
# Bound checkers of the unit (each bind statement is at the end of its file): the job manager's
# checker and the state-table properties of each ring controller (the proof's own module, also
# run in simulation); a test fails without them.
TB_JM_CHK := $(wildcard dv/checkers/vtm_job_mgr_chk.sv) dv/formal/vtm_ring_ctrl_fv.sv \
  $(wildcard dv/checkers/vtm_job_mgr_disp_chk.sv)
# Token bucket checker (vtm_jm_bw_bucket; bind at the end of the file).
TB_JM_BW_CHK := $(wildcard dv/checkers/vtm_job_mgr_bw_chk.sv)

# tb_jm_bin: $(1) build name, $(2) Verilator sources and options.
define tb_jm_bin
.PHONY: tb-jm-build-$(1)
tb-jm-build-$(1):
	@mkdir -p $(TB_JM_BUILD)/$(1)
	@flock $(TB_JM_BUILD)/$(1).lock $(VERILATOR) $(VL_SIM_FLAGS) $(TB_JM_VL_FLAGS) $(2) \
	  -Mdir $(TB_JM_BUILD)/$(1) -o V$(1) >$(TB_JM_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 60 $(TB_JM_BUILD)/$(1)/build.log; echo "build of $(1) failed"; exit 1; }
endef

# tb_jm_sim: $(1) test name, $(2) build name, $(3) test of the testbench (+TEST=), $(4) seed.
# The simulator's own exit status counts: an assertion that stops the run fails the test.
define tb_jm_sim
TESTS += $(1)
.PHONY: run-$(1)
run-$(1):
	@test -n "$(strip $(TB_JM_CHK))" -a -n "$(strip $(TB_JM_BW_CHK))" || \
	  { echo "$(1): no bound checker of vtm_job_mgr or of its token bucket"; \
	  echo "TEST FAILED (checker missing)"; exit 1; }
	@echo "build $(2) for $(1)"
	@$(MAKE) --no-print-directory tb-jm-build-$(2) \
	  || { echo "$(1): build failed"; echo "TEST FAILED (build)"; exit 1; }
	@$(TB_JM_BUILD)/$(2)/V$(2) +TEST=$(3) +SEED=$(4) +verilator+rand+reset+2 \
	  $(call vl_cov_run,$(strip $(1))) \
	  +verilator+seed+$(4) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

TB_JM_SRC := -f $(TB_JM_RTL_F) -f dv/common/common_chk.f $(TB_JM_CHK) $(TB_JM_BW_CHK) \
  -f dv/tests/jobmgr/tb_jobmgr.f --top-module tb_jobmgr
TB_JM_SRC_MACRO := $(TB_JM_SRC) -GNUM_RINGS=8 -GNUM_QR=2 -GK_MAX=16 -GMOD_MAX_I=3 -GAXI_DW=128 \
  -GSLOTS=12 -GREC_DEPTH=8
TB_JM_SRC_TC := $(TB_JM_SRC) -GNUM_RINGS=2 -GNUM_QR=1 -GK_MAX=4 -GMOD_MAX_I=2 -GAXI_DW=64 \
  -GSLOTS=14 -GREC_DEPTH=8

$(eval $(call tb_jm_bin,jm_macro,$(TB_JM_SRC_MACRO)))
$(eval $(call tb_jm_bin,jm_tc,$(TB_JM_SRC_TC)))
TEST_BUILDS += tb-jm-build-jm_macro tb-jm-build-jm_tc

# Test names and fixed seeds (macro-cell, then test chip). tb_jm_sim's last arguments stay on
# the line of the call: a line break inside a call adds a space to the argument after it.
TB_JM_TESTS := desc:401:411 ring:402:412 wrr:403:413 tiles:404:414 ring_abort_end:405:415 \
  bw:406:416 starve:407:417 recwait:408:418
tb_jm_w = $(word $(2),$(subst :, ,$(1)))
tb_jm_def = $(eval $(call tb_jm_sim,tb_jobmgr_$(1)$(2),$(3),jm_$(1),$(4)))
tb_jm_n = $(call tb_jm_w,$(1),1)
$(foreach t,$(TB_JM_TESTS),$(call tb_jm_def,$(call tb_jm_n,$(t)),,jm_macro,$(call tb_jm_w,$(t),2)))
$(foreach t,$(TB_JM_TESTS),$(call tb_jm_def,$(call tb_jm_n,$(t)),_tc,jm_tc,$(call tb_jm_w,$(t),3)))
