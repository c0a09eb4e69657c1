# Unit testbenches of the tile buffer (dv/tests/tilebuf) and of the QR engine (dv/tests/qr):
# class-based environments; the QR scoreboard compares R, z and the direction record bit for bit
# with the QR reference model over DPI (dv/model/vtm_model_qr.cpp), the tile-buffer scoreboard
# compares the element stream with a model of the input schedule written from the specification.
#   make run-<test>   builds with Verilator (once per configuration, under a lock so that
#                     parallel tests share the build) and runs the test with its fixed seed
# The design list is the product list; a planted-bug copy is run by pointing TB_TILEBUF_RTL_F or
# TB_QR_RTL_F at a list of that copy and TB_QR_BUILD at a build folder of its own.
# A test enters TESTS only once it passes against the RTL; the others run by name only (the
# list at the end of this fragment says which and why).
TB_QR_BUILD ?= $(BUILD)/tb-qr
TB_TILEBUF_RTL_F ?= $(RTL_F)
TB_QR_RTL_F ?= $(RTL_F)
TB_QR_CHK_F := dv/common/common_chk.f
# Bound checkers of the two units, where their designer has written them.
TB_TILEBUF_CHK := $(sort $(wildcard dv/checkers/vtm_tile_buf_*.sv))
TB_QR_ENGINE_CHK := $(sort $(wildcard dv/checkers/vtm_qr_engine_*.sv))
TB_QR_MODEL_SRC := $(CURDIR)/dv/model/vtm_model_qr.cpp

# tb_qr_sim: $(1) test name (also the test the binary runs, +TEST=), $(2) build name, $(3)
# Verilator sources and options, $(4) unit under test (for the messages), $(5) seed.
# The build log stays in the build folder; a failed build prints it. The simulator's own exit
# status counts: an assertion that stops the run fails the test.
define tb_qr_sim
.PHONY: run-$(1)
run-$(1):
	@mkdir -p $(TB_QR_BUILD)/$(2)
	@echo "build $(2) for $(1): $(3)"
	@flock $(TB_QR_BUILD)/$(2).lock $(VERILATOR) $(VL_SIM_FLAGS) $(3) -Mdir $(TB_QR_BUILD)/$(2) \
	  -o V$(2) >$(TB_QR_BUILD)/$(2)/build.log 2>&1 \
	  || { tail -n 60 $(TB_QR_BUILD)/$(2)/build.log; echo "$(1): build of $(4) failed"; \
	       echo "TEST FAILED (build)"; exit 1; }
	@$(TB_QR_BUILD)/$(2)/V$(2) +TEST=$(1) +SEED=$(5) +verilator+rand+reset+2 \
	  +verilator+seed+$(5) || { echo "TEST FAILED (simulator exit status)"; exit 1; }
endef

TB_TILEBUF_SRC := -f $(TB_TILEBUF_RTL_F) -f $(TB_QR_CHK_F) $(TB_TILEBUF_CHK) \
  -f dv/tests/tilebuf/tb_tilebuf.f --top-module tb_tilebuf

TB_TB128 := $(TB_TILEBUF_SRC) -GAXI_DW=128
TB_TB64 := $(TB_TILEBUF_SRC) -GAXI_DW=64

$(eval $(call tb_qr_sim,tb_tilebuf,tilebuf_dw128,$(TB_TB128),vtm_tile_buf,101))
$(eval $(call tb_qr_sim,tb_tilebuf_perf,tilebuf_dw128,$(TB_TB128),vtm_tile_buf,102))
$(eval $(call tb_qr_sim,tb_tilebuf_dw64,tilebuf_dw64,$(TB_TB64),vtm_tile_buf,103))
$(eval $(call tb_qr_sim,tb_tilebuf_perf_dw64,tilebuf_dw64,$(TB_TB64),vtm_tile_buf,104))

TB_QR_SRC := -f $(TB_QR_RTL_F) -f $(TB_QR_CHK_F) $(TB_QR_ENGINE_CHK) -f dv/tests/qr/tb_qr.f \
  --top-module tb_qr $(TB_QR_MODEL_SRC) -CFLAGS -I$(CURDIR)/dv/model

$(eval $(call tb_qr_sim,tb_qr_directed,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,201))
$(eval $(call tb_qr_sim,tb_qr_random,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,202))
$(eval $(call tb_qr_sim,tb_qr_stall,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,203))
$(eval $(call tb_qr_sim,tb_qr_corner,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,204))
$(eval $(call tb_qr_sim,tb_qr_perf,qr_mod256,$(TB_QR_SRC),vtm_qr_engine,205))
$(eval $(call tb_qr_sim,tb_qr_mod64,qr_mod64,$(TB_QR_SRC) -GMOD_MAX=2,vtm_qr_engine,206))

# In TESTS: the tile-buffer tests (functional and latency/interval, AXI_DW 128 and 64).
TESTS += tb_tilebuf tb_tilebuf_perf tb_tilebuf_dw64 tb_tilebuf_perf_dw64
