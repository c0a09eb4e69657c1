# Synthesis and layout (OpenROAD flow scripts in $(FLOW_HOME), platform asap7), build folder
# $(BUILD)/syn. Configurations in syn/config/, constraints syn/vtm.sdc (top) and syn/unit.sdc
# (one unit), timing report syn/vtm_timing.tcl, checked by syn/check_timing.sh.
#   make synth              macro-cell top (vtm_top_macro): hierarchical synthesis (syn/config/
#                           macro.mk), then static timing of the netlist at the slow (WC) and
#                           fast (BC) corners; reports the worst setup slack and the bounded
#                           clock domain crossing, and fails when a setup slack is negative or a
#                           crossing path is unbounded or fails its bound
#   make pnr                test-chip top (vtm_top_testchip) through the whole stock flow
#                           (synthesis to routed and finished layout), then timing at both
#                           corners with the extracted parasitics; fails on a negative setup or
#                           hold slack, an unrouted net or a detailed-router violation. Not part
#                           of the per-landing CI (hours, not minutes).
#   make syn-unit UNIT=<module> [SYN_UNIT_HIER=1]
#                           one unit alone, default parameters (the macro-cell configuration's),
#                           synthesis (flat, or hierarchical with SYN_UNIT_HIER=1) and floorplan,
#                           timing at 2 ns at both corners; reports the cell count and the worst
#                           setup path; fails on negative setup slack
# Each run starts from an empty folder and fails when a tool is missing, the flow or the timing
# script exits non-zero, or a report section that the check reads is missing.
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := $(BUILD)/syn
SYN_CORES ?= $(JOBS)
SYN_ROOT := $(CURDIR)

# The flow runs as its own make, without this make's command-line variables (UNIT, BUILD, ...),
# with TMPDIR=/tmp (Yosys's ABC hangs with a long TMPDIR), in the current folder.
# $(1): configuration name in syn/config/, $(2): extra variables, $(3): flow targets.
syn_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES TMPDIR=/tmp \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$$PWD \
  DESIGN_CONFIG=$(SYN_ROOT)/syn/config/$(1).mk NUM_CORES=$(SYN_CORES) $(2) $(3)

# $(1): target name, $(2): work folder (emptied first).
define syn_prepare
	@for tool in yosys openroad; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "$(1): required tool $$tool not found"; \
	    echo "$(1): FAILED"; exit 1; }; \
	done
	@test -f $(FLOW_HOME)/Makefile || { echo "$(1): no flow in FLOW_HOME=$(FLOW_HOME)"; \
	  echo "$(1): FAILED"; exit 1; }
	@rm -rf $(2) && mkdir -p $(2)
endef

# $(1): target name, $(2): work folder, $(3): configuration, $(4): extra variables,
# $(5): flow targets.
define syn_run_flow
	@echo "$(1): flow '$(5)' in $(2), log $(2)/flow.log"
	@cd $(2) && $(call syn_flow,$(3),$(4),$(5)) > flow.log 2>&1 || \
	  { tail -n 30 flow.log; echo "$(1): flow failed, see $(2)/flow.log"; \
	    echo "$(1): FAILED"; exit 1; }
endef

# $(1): target name, $(2): work folder, $(3): configuration, $(4): extra variables,
# $(5): database, constraints and stage (see syn/vtm_timing.tcl), separated by spaces.
define syn_run_timing
	@echo "$(1): timing of $(word 1,$(5)) at both corners, log $(2)/timing.log"
	@cd $(2) && VTM_TIMING_ODB=$(word 1,$(5)) VTM_TIMING_SDC=$(word 2,$(5)) \
	  VTM_TIMING_STAGE=$(word 3,$(5)) \
	  VTM_TIMING_REPORT=timing.rpt \
	  $(call syn_flow,$(3),$(4),run RUN_SCRIPT=$(SYN_ROOT)/syn/vtm_timing.tcl \
	    RUN_LOG_NAME_STEM=vtm_timing) > timing.log 2>&1 || \
	  { tail -n 30 timing.log; echo "$(1): timing script failed, see $(2)/timing.log"; \
	    echo "$(1): FAILED"; exit 1; }
endef

.PHONY: synth pnr syn-unit

SYN_UNIT_DIR = $(SYN_BUILD)/unit/$(UNIT)
# SYN_UNIT_HIER=1: hierarchical synthesis (the flow's SYNTH_HIERARCHICAL), so that the flow's cell
# report (reports/.../synth_stat.txt) gives the cells of each submodule above the platform's keep
# size; the cell count and timing are those of the same netlist.
SYN_UNIT_HIER ?=
SYN_UNIT_VARS = VTM_UNIT=$(UNIT) $(if $(SYN_UNIT_HIER),SYNTH_HIERARCHICAL=1)
SYN_FP_DB = 2_floorplan.odb 2_floorplan.sdc unplaced
syn-unit:
	@test -n "$(UNIT)" || { echo "syn-unit: UNIT=<module> is required"; exit 1; }
	$(call syn_prepare,syn-unit $(UNIT),$(SYN_UNIT_DIR))
	$(call syn_run_flow,syn-unit $(UNIT),$(SYN_UNIT_DIR),unit,$(SYN_UNIT_VARS),floorplan)
	$(call syn_run_timing,syn-unit $(UNIT),$(SYN_UNIT_DIR),unit,$(SYN_UNIT_VARS),$(SYN_FP_DB))
	@syn/check_timing.sh "syn-unit $(UNIT)" $(SYN_UNIT_DIR)/timing.rpt setup

SYN_MACRO_DIR = $(SYN_BUILD)/macro
synth:
	$(call syn_prepare,synth,$(SYN_MACRO_DIR))
	$(call syn_run_flow,synth,$(SYN_MACRO_DIR),macro,,synth)
	$(call syn_run_timing,synth,$(SYN_MACRO_DIR),macro,,1_synth.odb 1_synth.sdc unplaced)
	@syn/check_timing.sh synth $(SYN_MACRO_DIR)/timing.rpt setup

SYN_TESTCHIP_DIR = $(SYN_BUILD)/testchip
SYN_TESTCHIP_LOGS = $(SYN_TESTCHIP_DIR)/logs/asap7/vtm_top_testchip/base
pnr:
	$(call syn_prepare,pnr,$(SYN_TESTCHIP_DIR))
	$(call syn_run_flow,pnr,$(SYN_TESTCHIP_DIR),testchip,,finish)
	$(call syn_run_timing,pnr,$(SYN_TESTCHIP_DIR),testchip,,6_final.odb 6_final.sdc routed)
	@syn/check_timing.sh pnr $(SYN_TESTCHIP_DIR)/timing.rpt signoff \
	  $(SYN_TESTCHIP_LOGS)/5_2_route.json
