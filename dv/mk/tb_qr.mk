# Unit testbenches of the tile buffer (dv/tests/tilebuf) and of the QR engine (dv/tests/qr):
# class-based environments; the QR scoreboard compares R, z and the direction record bit for bit
# with the QR reference model over DPI (dv/model/vtm_model_qr.cpp), the tile-buffer scoreboard
# compares the element stream (QR port) and the y vectors of TILE_Y tiles (replay port) with a
# model of the input schedule and the slot layout written from the specification.
#   make run-<test>   builds with Verilator (once per configuration, under a lock so that
#                     parallel tests share the build) and runs the test with its fixed seed
# The design list is the product list; a planted-bug copy is run by pointing TB_TILEBUF_RTL_F or
# TB_QR_RTL_F at a list of that copy and TB_QR_BUILD at a build folder of its own.
# A test enters TESTS only once it passes against the RTL; a failing one would run by name only
# and be listed at the end of this fragment with the reason (none today).
TB_QR_BUILD ?= $(BUILD)/tb-qr
TB_TILEBUF_RTL_F ?= $(RTL_F)
TB_QR_RTL_F ?= $(RTL_F)
# Extra Verilator options of these builds only (a planted-bug run may add -CFLAGS -O0); the
# C++ build uses at most two jobs (shared machine).
TB_QR_VL_EXTRA ?=
TB_QR_VL_FLAGS = -j 2 $(TB_QR_VL_EXTRA)
TB_QR_CHK_F := dv/common/common_chk.f
# Bound checkers of the two units (written by their designer); a test fails without them.
TB_TILEBUF_CHK := $(sort $(wildcard dv/checkers/vtm_tile_buf_*.sv))
TB_QR_ENGINE_CHK := $(sort $(wildcard dv/checkers/vtm_qr_engine_*.sv))
TB_QR_MODEL_SRC := $(CURDIR)/dv/model/vtm_model_qr.cpp

# tb_qr_bin: $(1) build name, $(2) Verilator sources and options. Target tb-qr-build-$(1) runs
# Verilator under the build's lock (make test's shared-build stage builds it before the suite;
# each test runs it again, which Verilator finds up to date when nothing changed).
define tb_qr_bin
.PHONY: tb-qr-build-$(1)
tb-qr-build-$(1):
	@mkdir -p $(TB_QR_BUILD)/$(1)
	@flock $(TB_QR_BUILD)/$(1).lock $(VERILATOR) $(VL_SIM_FLAGS) $(TB_QR_VL_FLAGS) $(2) \
	  -Mdir $(TB_QR_BUILD)/$(1) -o V$(1) >$(TB_QR_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 60 $(TB_QR_BUILD)/$(1)/build.log; echo "build of $(1) failed"; exit 1; }
endef

# tb_qr_sim: $(1) test name (also the test the binary runs, +TEST=), $(2) build name, $(3)
# Verilator sources and options, $(4) unit under test (for the messages), $(5) seed, $(6) the
# unit's bound checker files (a test without them fails: the checkers are part of the test).
# The build log stays in the build folder; a failed build prints it. The simulator's own exit
# status counts: an assertion that stops the run fails the test. Each test also has a cycle
# watchdog of its own (+MAX_CYCLES, in the testbench top).
define tb_qr_sim
.PHONY: run-$(1)
run-$(1):
	@test -n "$(strip $(6))" || { echo "$(1): no bound checker of $(4) found"; \
	  echo "TEST FAILED (checker missing)"; exit 1; }
	@echo "build $(2) for $(1): $(3)"
	@$(MAKE) --no-print-directory tb-qr-build-$(2) \
	  || { echo "$(1): build of $(4) failed"; echo "TEST FAILED (build)"; exit 1; }
	@$(TB_QR_BUILD)/$(2)/V$(2) +TEST=$(1) +SEED=$(5) +verilator+rand+reset+2 \
	  $(call vl_cov_run,$(strip $(1))) \
	  +verilator+seed+$(5) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

TB_TBC = $(TB_TILEBUF_CHK)
TB_QRC = $(TB_QR_ENGINE_CHK)

TB_TILEBUF_SRC := -f $(TB_TILEBUF_RTL_F) -f $(TB_QR_CHK_F) $(TB_TILEBUF_CHK) \
  -f dv/tests/tilebuf/tb_tilebuf.f --top-module tb_tilebuf

# Slots of the tile buffer as the two configurations set them (vtm_top_macro: AXI_DW 128,
# vtm_top_testchip: AXI_DW 64), read from the wrappers so that the tests follow them; a wrapper
# without a SLOTS value makes the build fail.
tb_tb_slots = $(shell sed -n 's/^ *\.SLOTS *(\([0-9]*\)).*/\1/p' $(1))
TB_TB_SLOTS_MACRO := $(call tb_tb_slots,rtl/top/vtm_top_macro.sv)
TB_TB_SLOTS_TC := $(call tb_tb_slots,rtl/top/vtm_top_testchip.sv)
TB_TB128 := $(TB_TILEBUF_SRC) -GAXI_DW=128 -GSLOTS=$(TB_TB_SLOTS_MACRO)
TB_TB64 := $(TB_TILEBUF_SRC) -GAXI_DW=64 -GSLOTS=$(TB_TB_SLOTS_TC)
TB_TBB128 := tilebuf_dw128_s$(TB_TB_SLOTS_MACRO)
TB_TBB64 := tilebuf_dw64_s$(TB_TB_SLOTS_TC)

$(eval $(call tb_qr_bin,$(TB_TBB128),$(TB_TB128)))
$(eval $(call tb_qr_bin,$(TB_TBB64),$(TB_TB64)))
TEST_BUILDS += tb-qr-build-$(TB_TBB128) tb-qr-build-$(TB_TBB64)
$(eval $(call tb_qr_sim,tb_tilebuf,$(TB_TBB128),$(TB_TB128),vtm_tile_buf,101,$(TB_TBC)))
$(eval $(call tb_qr_sim,tb_tilebuf_perf,$(TB_TBB128),$(TB_TB128),vtm_tile_buf,102,$(TB_TBC)))
$(eval $(call tb_qr_sim,tb_tilebuf_reset,$(TB_TBB128),$(TB_TB128),vtm_tile_buf,105,$(TB_TBC)))
$(eval $(call tb_qr_sim,tb_tilebuf_y,$(TB_TBB128),$(TB_TB128),vtm_tile_buf,107,$(TB_TBC)))
$(eval $(call tb_qr_sim,tb_tilebuf_y_reset,$(TB_TBB128),$(TB_TB128),vtm_tile_buf,108,$(TB_TBC)))
$(eval $(call tb_qr_sim,tb_tilebuf_dw64,$(TB_TBB64),$(TB_TB64),vtm_tile_buf,103,$(TB_TBC)))
$(eval $(call tb_qr_sim,tb_tilebuf_perf_dw64,$(TB_TBB64),$(TB_TB64),vtm_tile_buf,104,$(TB_TBC)))
$(eval $(call tb_qr_sim,tb_tilebuf_reset_dw64,$(TB_TBB64),$(TB_TB64),vtm_tile_buf,106,$(TB_TBC)))
$(eval $(call tb_qr_sim,tb_tilebuf_y_dw64,$(TB_TBB64),$(TB_TB64),vtm_tile_buf,109,$(TB_TBC)))
$(eval $(call tb_qr_sim,tb_tilebuf_y_reset_dw64,$(TB_TBB64),$(TB_TB64),vtm_tile_buf,110,$(TB_TBC)))

TB_QR_SRC := -f $(TB_QR_RTL_F) -f $(TB_QR_CHK_F) $(TB_QR_ENGINE_CHK) -f dv/tests/qr/tb_qr.f \
  --top-module tb_qr $(TB_QR_MODEL_SRC) -CFLAGS -I$(CURDIR)/dv/model
# Test-chip configuration of the engine: MOD_MAX = MOD_QAM64 (vtm_mod_e value 2).
TB_QR_SRC64 := $(TB_QR_SRC) -GMOD_MAX=2

$(eval $(call tb_qr_bin,qr_mod256,$(TB_QR_SRC)))
$(eval $(call tb_qr_bin,qr_mod64,$(TB_QR_SRC64)))
TEST_BUILDS += tb-qr-build-qr_mod256 tb-qr-build-qr_mod64

# tb_qr_csd: exhaustive test of the canonical-signed-digit unit (vtm_qr_csd) in every
# configuration the engine and the replay use, against the specification's csd formula (no
# checker: the unit has no handshake); about 2^26 cycles.
TB_QR_CSD_SRC := -f $(TB_QR_RTL_F) dv/tests/qr/tb_qr_csd_one.sv dv/tests/qr/tb_qr_csd.sv \
  --top-module tb_qr_csd
$(eval $(call tb_qr_bin,qr_csd,$(TB_QR_CSD_SRC)))
TEST_BUILDS += tb-qr-build-qr_csd
.PHONY: run-tb_qr_csd
run-tb_qr_csd:
	@$(MAKE) --no-print-directory tb-qr-build-qr_csd \
	  || { echo "tb_qr_csd: build failed"; echo "TEST FAILED (build)"; exit 1; }
	@$(TB_QR_BUILD)/qr_csd/Vqr_csd $(call vl_cov_run,tb_qr_csd) \
	  || { echo "TEST FAILED (simulator exit status)"; exit 1; }
$(eval $(call tb_qr_sim,tb_qr_directed,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,201,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_random,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,202,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_stall,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,203,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_corner,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,204,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_perf,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,205,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_reset,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,207,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_mod64,qr_mod64,$(TB_QR_SRC64),vtm_qr_engine,206,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_directed_mod64,qr_mod64,$(TB_QR_SRC64),vtm_qr_engine,211,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_stall_mod64,qr_mod64,$(TB_QR_SRC64),vtm_qr_engine,213,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_corner_mod64,qr_mod64,$(TB_QR_SRC64),vtm_qr_engine,214,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_perf_mod64,qr_mod64,$(TB_QR_SRC64),vtm_qr_engine,215,$(TB_QRC)))
$(eval $(call tb_qr_sim,tb_qr_reset_mod64,qr_mod64,$(TB_QR_SRC64),vtm_qr_engine,217,$(TB_QRC)))

# In TESTS: every test above that passes against the RTL (tile buffer at AXI_DW 128 and 64; QR
# engine at MOD_MAX 256-QAM and, as in the test chip, 64-QAM).
TESTS += tb_tilebuf tb_tilebuf_perf tb_tilebuf_reset
TESTS += tb_tilebuf_dw64 tb_tilebuf_perf_dw64 tb_tilebuf_reset_dw64
# TILE_Y and TILE_H tiles mixed (both ports, command order, slot credits): new tests, in TESTS
# whether they pass or not; a failing one is listed in dv/known_failures.txt with its reason.
TESTS += tb_tilebuf_y tb_tilebuf_y_reset tb_tilebuf_y_dw64 tb_tilebuf_y_reset_dw64
TESTS += tb_qr_directed tb_qr_random tb_qr_stall tb_qr_corner tb_qr_perf tb_qr_reset
TESTS += tb_qr_mod64 tb_qr_directed_mod64 tb_qr_stall_mod64 tb_qr_corner_mod64 tb_qr_perf_mod64
TESTS += tb_qr_reset_mod64 tb_qr_csd
