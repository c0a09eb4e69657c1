# Detection lane: lint and elaboration tops, and the synthesis and timing run of one level
# stage (OpenROAD flow scripts in FLOW_HOME, platform asap7, syn/lane/config.mk and
# syn/lane/constraint.sdc).
#   make syn-lane-level  synthesis of vtm_kb_level (ST = 6, K_MAX = 16, 256-QAM), then a timing
#                        report of the synthesized netlist at both corners (ideal clock, data
#                        pins only) in $(BUILD)/rtl-lane/syn/timing.rpt, checked by
#                        syn/check_timing.sh (fails on negative setup slack). A missing tool, a
#                        failed step or an incomplete report fails the target.
#   SYN_LANE_HIER=1      the same run, hierarchical (the flow's SYNTH_HIERARCHICAL with a keep size
#                        of SYN_LANE_KEEP = 100 NAND2 equivalents, so that every submodule, FIFOs
#                        included, keeps its boundary) in $(BUILD)/rtl-lane/syn-hier: the flow's
#                        cell report (reports/.../synth_stat.txt) gives the cells of each
#                        submodule. Logic is not optimised across kept boundaries, so its cell
#                        count and slack are worse than the flat run's.
#   make lane-level-regs register and operator inventory of one stage (ST = LANE_LEVEL_ST,
#                        default 6; K_MAX = 16, 256-QAM) per submodule instance, from the RTL
#                        before technology mapping (dv/scripts/vtm_reg_inventory.py: flip-flop bits
#                        per register, multiplexer bits, arithmetic and compare operators with
#                        their widths), in $(BUILD)/rtl-lane/regs-st<ST>/regs.txt.
#   make lane-regs       the same inventory of the whole lane (vtm_lane, default parameters:
#                        K_MAX = 16, 256-QAM; LANE_REGS_PARAMS adds -G settings, e.g. "K_MAX=4
#                        MOD_MAX=vtm_pkg::MOD_QAM64 IN_DEPTH=1" for the test-chip lane, with
#                        LANE_REGS_TAG=tc naming its folder), every instance, then a table by
#                        module type (instances, flop, multiplexer and operator bits), in
#                        $(BUILD)/rtl-lane/regs-lane-<tag>/regs.txt. LANE_REGS_FLAT=1: the lane
#                        flattened first (the flops a flat synthesis keeps: constant ones, such
#                        as rows a stage drives 0, removed), flop bits by instance path, in
#                        $(BUILD)/rtl-lane/regs-lane-<tag>-flat/regs.txt.
# The level stage is a top of its own as well as inside vtm_lane.
LINT_TOPS += vtm_kb_level vtm_lane
ELAB_TOPS += vtm_kb_level vtm_lane

SYN_LANE_HIER ?=
SYN_LANE_KEEP ?= 100
SYN_LANE_WORK = $(CURDIR)/$(BUILD)/rtl-lane/syn$(if $(SYN_LANE_HIER),-hier)
SYN_LANE_VARS = $(if $(SYN_LANE_HIER),SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=$(SYN_LANE_KEEP))
SYN_LANE_CONFIG = $(CURDIR)/syn/lane/config.mk
SYN_LANE_RESULTS = $(SYN_LANE_WORK)/results/asap7/vtm_kb_level/base
SYN_LANE_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES TMPDIR=/tmp \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(SYN_LANE_WORK) \
  DESIGN_CONFIG=$(SYN_LANE_CONFIG) $(SYN_LANE_VARS)

.PHONY: syn-lane-level lane-level-regs lane-regs
LANE_LEVEL_ST ?= 6
LANE_LEVEL_REGS = $(BUILD)/rtl-lane/regs-st$(LANE_LEVEL_ST)
lane-level-regs:
	@mkdir -p $(LANE_LEVEL_REGS)
	@$(PYTHON) dv/scripts/vtm_reg_inventory.py --top vtm_kb_level --param ST=$(LANE_LEVEL_ST) \
	  --out $(LANE_LEVEL_REGS) $(PKG_F) rtl/common/common.f rtl/lane/lane.f \
	  > $(LANE_LEVEL_REGS)/regs.txt || { echo "lane-level-regs: FAILED"; exit 1; }
	@tail -n 1 $(LANE_LEVEL_REGS)/regs.txt
	@echo "lane-level-regs: $(LANE_LEVEL_REGS)/regs.txt"

LANE_REGS_PARAMS ?=
LANE_REGS_TAG ?= default
LANE_REGS_FLAT ?=
LANE_REGS = $(BUILD)/rtl-lane/regs-lane-$(LANE_REGS_TAG)$(if $(LANE_REGS_FLAT),-flat)
lane-regs:
	@mkdir -p $(LANE_REGS)
	@$(PYTHON) dv/scripts/vtm_reg_inventory.py --top vtm_lane \
	  $(if $(LANE_REGS_FLAT),--flat,--summary) \
	  $(foreach p,$(LANE_REGS_PARAMS),--param $(p)) --out $(LANE_REGS) $(PKG_F) \
	  rtl/common/common.f rtl/lane/lane.f > $(LANE_REGS)/regs.txt \
	  || { echo "lane-regs: FAILED"; exit 1; }
	@if [ -n "$(LANE_REGS_FLAT)" ]; then tail -n 1 $(LANE_REGS)/regs.txt; \
	else sed -n '/^summary/,$$p' $(LANE_REGS)/regs.txt; fi
	@echo "lane-regs: $(LANE_REGS)/regs.txt"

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
