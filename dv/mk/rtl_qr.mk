# Tile buffer and QR engine: lint and elaboration tops, and the QR engine's synthesis and timing
# run (OpenROAD flow scripts in FLOW_HOME, platform asap7, syn/qr/config.mk and
# syn/qr/constraint.sdc).
#   make syn-qr   synthesis of vtm_qr_engine, then a timing report of the synthesized netlist
#                 at both corners (ideal clock, data pins only) in
#                 $(BUILD)/rtl-qr/syn/timing.rpt; prints the worst setup slack. A missing tool,
#                 a failed step or an incomplete report fails the target.
LINT_TOPS += vtm_tile_buf vtm_qr_engine
ELAB_TOPS += vtm_tile_buf vtm_qr_engine

FLOW_HOME ?= /opt/orfs/flow
SYN_QR_WORK := $(CURDIR)/$(BUILD)/rtl-qr/syn
SYN_QR_CONFIG := $(CURDIR)/syn/qr/config.mk
SYN_QR_REPORT := $(SYN_QR_WORK)/timing.rpt
SYN_QR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_QR_CONFIG) \
  WORK_HOME=$(SYN_QR_WORK)

.PHONY: syn-qr
syn-qr:
	@test -d $(FLOW_HOME) || { echo "syn-qr: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@mkdir -p $(SYN_QR_WORK)
	@rm -f $(SYN_QR_REPORT)
	$(SYN_QR_FLOW) synth
	$(SYN_QR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/vtm_timing.tcl \
	  VTM_TIMING_ODB=1_synth.odb VTM_TIMING_SDC=1_synth.sdc \
	  VTM_TIMING_STAGE=unplaced VTM_TIMING_REPORT=$(SYN_QR_REPORT) RUN_LOG_NAME_STEM=timing_qr
	@grep -q "^vtm_timing: complete" $(SYN_QR_REPORT) \
	  || { echo "syn-qr: timing report incomplete"; exit 1; }
	@grep "^vtm_timing: cells\|setup" $(SYN_QR_REPORT)
