# Lane unit testbench (dv/tests/lane): class-based environment, bit-exact scoreboard against the
# detection reference model over DPI (needs model_det.mk for the model sources).
#   make run-tb_lane   builds with Verilator and runs one seed (TB_LANE_SEED)
# Not in TESTS until rtl/lane/vtm_lane.sv exists; the line below enables it then.
# TESTS += tb_lane
TB_LANE_DIR := $(BUILD)/spec-det/tb_lane
TB_LANE_SEED ?= 1
TB_LANE_SRC := -f $(PKG_F) -f rtl/common/common.f -f rtl/lane/lane.f -f dv/common/common_chk.f \
  -f dv/tests/lane/tb_lane.f

.PHONY: run-tb_lane
run-tb_lane:
	@test -f rtl/lane/vtm_lane.sv || { echo "tb_lane: rtl/lane/vtm_lane.sv does not exist"; \
	  echo "TEST FAILED"; exit 1; }
	@mkdir -p $(TB_LANE_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) -Mdir $(TB_LANE_DIR) --top-module tb_lane -o tb_lane \
	  $(TB_LANE_SRC) $(CURDIR)/$(MODEL_DET_SRC) -CFLAGS -I$(CURDIR)/dv/model
	$(TB_LANE_DIR)/tb_lane +verilator+rand+reset+2 +verilator+seed+$(TB_LANE_SEED)
