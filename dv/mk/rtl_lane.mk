# Detection lane: lint and elaboration tops, and the synthesis and timing run of one level
# stage (OpenROAD flow scripts in FLOW_HOME, platform asap7, syn/lane/config.mk and
# syn/lane/constraint.sdc).
#   make syn-lane-level  synthesis of vtm_kb_level (ST = 6, K_MAX = 16, 256-QAM), then a timing
#                        report of the synthesized netlist at both corners (ideal clock, data
#                        pins only) in $(BUILD)/rtl-lane/syn/timing.rpt, checked by
#                        syn/check_timing.sh (fails on negative setup slack). A missing tool, a
#                        failed step or an incomplete report fails the target.
# The level stage is a top of its own as well as inside vtm_lane.
LINT_TOPS += vtm_kb_level vtm_lane
ELAB_TOPS += vtm_kb_level vtm_lane

SYN_LANE_WORK = $(CURDIR)/$(BUILD)/rtl-lane/syn
SYN_LANE_CONFIG = $(CURDIR)/syn/lane/config.mk
SYN_LANE_RESULTS = $(SYN_LANE_WORK)/results/asap7/vtm_kb_level/base
SYN_LANE_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES TMPDIR=/tmp \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(SYN_LANE_WORK) \
  DESIGN_CONFIG=$(SYN_LANE_CONFIG)

.PHONY: syn-lane-level
syn-lane-level:
	@for tool in yosys openroad; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "syn-lane-level: $$tool not found"; exit 1; }; \
	done
	@test -f $(FLOW_HOME)/Makefile || { echo "syn-lane-level: no flow in $(FLOW_HOME)"; exit 1; }
	@rm -rf $(SYN_LANE_WORK) && mkdir -p $(SYN_LANE_WORK)
	@echo "syn-lane-level: synthesis, log $(SYN_LANE_WORK)/flow.log"
	@$(SYN_LANE_FLOW) synth > $(SYN_LANE_WORK)/flow.log 2>&1 \
	  || { tail -n 30 $(SYN_LANE_WORK)/flow.log; echo "syn-lane-level: FAILED"; exit 1; }
	@echo "syn-lane-level: timing, log $(SYN_LANE_WORK)/timing.log"
	@cd $(SYN_LANE_WORK) && VTM_TIMING_ODB=1_synth.odb \
	  VTM_TIMING_SDC=1_synth.sdc VTM_TIMING_STAGE=unplaced \
	  VTM_TIMING_REPORT=$(SYN_LANE_WORK)/timing.rpt \
	  $(SYN_LANE_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/vtm_timing.tcl \
	  RUN_LOG_NAME_STEM=timing_lane > $(SYN_LANE_WORK)/timing.log 2>&1 \
	  || { tail -n 30 $(SYN_LANE_WORK)/timing.log; echo "syn-lane-level: FAILED"; exit 1; }
	@syn/check_timing.sh syn-lane-level $(SYN_LANE_WORK)/timing.rpt setup
