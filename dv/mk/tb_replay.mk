# Unit testbench of the rotation replay (dv/tests/replay): class-based environment; the
# scoreboard compares every z with the QR reference model over DPI (vtm_model_replay, and
# vtm_model_qr for the engine's own y path of the same y), in arrival order.
#   make run-tb_replay_<name>       REC_DEPTH 8 (macro-cell)
#   make run-tb_replay_<name>_rd4   REC_DEPTH 4 (test chip)
# Each builds with Verilator (once per parameter set, under a lock so that parallel tests share
# the build) and runs the test with its fixed seed. The design list is the product list; a
# planted-bug copy is run by pointing TB_REPLAY_RTL_F at a list of that copy and
# TB_REPLAY_BUILD at a build folder of its own.
TB_REPLAY_BUILD ?= $(BUILD)/tb-replay
TB_REPLAY_RTL_F ?= $(RTL_F)
# Extra Verilator options of these builds only; the C++ build uses at most two jobs.
TB_REPLAY_VL_EXTRA ?=
TB_REPLAY_VL_FLAGS = -j 2 $(TB_REPLAY_VL_EXTRA)
# Bound checker of the unit (written by its designer); a test fails without it.
TB_REPLAY_CHK := $(sort $(wildcard dv/checkers/vtm_rot_replay_*.sv))
TB_REPLAY_MODEL_SRC := $(CURDIR)/dv/model/vtm_model_qr.cpp

# tb_replay_bin: $(1) build name, $(2) Verilator sources and options. Target
# tb-replay-build-$(1) runs Verilator under the build's lock (make test's shared-build stage
# builds it before the suite; each test runs it again, which Verilator finds up to date when
# nothing changed).
define tb_replay_bin
.PHONY: tb-replay-build-$(1)
tb-replay-build-$(1):
	@mkdir -p $(TB_REPLAY_BUILD)/$(1)
	@flock $(TB_REPLAY_BUILD)/$(1).lock $(VERILATOR) $(VL_SIM_FLAGS) $(TB_REPLAY_VL_FLAGS) $(2) \
	  -Mdir $(TB_REPLAY_BUILD)/$(1) -o V$(1) >$(TB_REPLAY_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 60 $(TB_REPLAY_BUILD)/$(1)/build.log; echo "build of $(1) failed"; exit 1; }
endef

# tb_replay_sim: $(1) test name (also the test the binary runs, +TEST=), $(2) build name, $(3)
# Verilator sources and options, $(4) seed. The build log stays in the build folder; a failed
# build prints it. The simulator's own exit status counts: an assertion that stops the run
# fails the test. Each test also has a cycle watchdog (+MAX_CYCLES, in the testbench top).
define tb_replay_sim
.PHONY: run-$(1)
run-$(1):
	@test -n "$(strip $(TB_REPLAY_CHK))" || { echo "$(1): no bound checker of vtm_rot_replay"; \
	  echo "TEST FAILED (checker missing)"; exit 1; }
	@echo "build $(2) for $(1): $(3)"
	@$(MAKE) --no-print-directory tb-replay-build-$(2) \
	  || { echo "$(1): build failed"; echo "TEST FAILED (build)"; exit 1; }
	@$(TB_REPLAY_BUILD)/$(2)/V$(2) +TEST=$(1) +SEED=$(4) +verilator+rand+reset+2 \
	  $(call vl_cov_run,$(strip $(1))) \
	  +verilator+seed+$(4) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

TB_REPLAY_SRC := -f $(TB_REPLAY_RTL_F) -f dv/common/common_chk.f $(TB_REPLAY_CHK) \
  -f dv/tests/replay/tb_replay.f --top-module tb_replay $(TB_REPLAY_MODEL_SRC) \
  -CFLAGS -I$(CURDIR)/dv/model
TB_REPLAY_SRC8 := $(TB_REPLAY_SRC) -GREC_DEPTH=8
TB_REPLAY_SRC4 := $(TB_REPLAY_SRC) -GREC_DEPTH=4

$(eval $(call tb_replay_bin,replay_rd8,$(TB_REPLAY_SRC8)))
$(eval $(call tb_replay_bin,replay_rd4,$(TB_REPLAY_SRC4)))
TEST_BUILDS += tb-replay-build-replay_rd8 tb-replay-build-replay_rd4

# Test names and fixed seeds (REC_DEPTH 8, then 4).
TB_REPLAY_TESTS := directed:301:311 random:302:312 late:303:313 gen:304:314 stall:305:315 \
  reset:306:316 perf:307:317
tb_replay_w = $(word $(2),$(subst :, ,$(1)))
tb_replay_n = tb_replay_$(call tb_replay_w,$(1),1)
# A line break inside a call adds a space to the argument after it: only the sources follow one.
$(foreach t,$(TB_REPLAY_TESTS),$(eval $(call tb_replay_sim,$(call tb_replay_n,$(t)),replay_rd8,\
  $(TB_REPLAY_SRC8),$(call tb_replay_w,$(t),2))))
$(foreach t,$(TB_REPLAY_TESTS),$(eval $(call tb_replay_sim,$(call tb_replay_n,$(t))_rd4,replay_rd4,\
  $(TB_REPLAY_SRC4),$(call tb_replay_w,$(t),3))))
TB_REPLAY_ALL := $(foreach t,$(TB_REPLAY_TESTS),tb_replay_$(call tb_replay_w,$(t),1) \
  tb_replay_$(call tb_replay_w,$(t),1)_rd4)

# In TESTS: every test above (REC_DEPTH 8 and 4); a failing one stays and is listed in
# dv/known_failures.txt with its reason.
TESTS += $(TB_REPLAY_ALL)
