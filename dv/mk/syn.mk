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
#   make pnr-unit UNIT=<module>
#                           one unit with the parameters that the test-chip top gives it (read
#                           from the top's front end) through the whole stock flow
#                           (syn/config/pnr_unit.mk, syn/unit.sdc), then timing at both corners
#                           with the extracted parasitics; fails as make pnr does
#   make pnr-unit-selftest UNIT=<module>
#                           after make pnr-unit: the report check on broken copies of its
#                           report and metrics, each of which it must fail
#   make synth-cdc-selftest the crossing check of the timing report on a small test design
#                           (syn/selftest: the block's APB crossing and reset synchronisers):
#                           passes on the design as it is and fails on each copy with one
#                           planted unsynchronised path (syn/cdc_selftest.sh)
#   make syn-unit UNIT=<module> [SYN_UNIT_HIER=1] [SYN_UNIT_PARAMS="NAME VALUE ..."
#                 SYN_UNIT_TAG=<name>]
#                           one unit alone, default parameters (the macro-cell configuration's)
#                           or those of SYN_UNIT_PARAMS (the flow's VERILOG_TOP_PARAMS, name and
#                           value pairs; an enumerated value by its package name, such as
#                           "K_MAX 4 MOD_MAX vtm_pkg::MOD_QAM64 IN_DEPTH 2" for the test chip's
#                           lane; work folder unit/<module>-<SYN_UNIT_TAG> when a tag is given),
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
# $(5): flow targets, $(6): log file in the work folder (default flow.log), $(7): a command that
# the flow runs under (such as flock LOCKFILE; default none).
define syn_run_flow
	@echo "$(1): flow '$(notdir $(5))' in $(2), log $(2)/$(or $(strip $(6)),flow.log)"
	@cd $(2) && $(strip $(7)) $(call syn_flow,$(3),$(4),$(5)) > $(or $(strip $(6)),flow.log) 2>&1 || \
	  { tail -n 30 $(or $(strip $(6)),flow.log); \
	    echo "$(1): flow failed, see $(2)/$(or $(strip $(6)),flow.log)"; echo "$(1): FAILED"; \
	    exit 1; }
endef

# $(1): target name, $(2): work folder, $(3): configuration, $(4): extra variables,
# $(5): database, constraints and stage (see syn/vtm_timing.tcl), separated by spaces;
# $(6): name of the report and log in the work folder (default timing: timing.rpt, timing.log).
define syn_run_timing
	@echo "$(1): timing of $(word 1,$(5)) at both corners, log $(2)/$(or $(strip $(6)),timing).log"
	@cd $(2) && VTM_TIMING_ODB=$(word 1,$(5)) VTM_TIMING_SDC=$(word 2,$(5)) \
	  VTM_TIMING_STAGE=$(word 3,$(5)) \
	  VTM_TIMING_REPORT=$(or $(strip $(6)),timing).rpt \
	  $(call syn_flow,$(3),$(4),run RUN_SCRIPT=$(SYN_ROOT)/syn/vtm_timing.tcl \
	    RUN_LOG_NAME_STEM=vtm_$(or $(strip $(6)),timing)) > $(or $(strip $(6)),timing).log 2>&1 || \
	  { tail -n 30 $(or $(strip $(6)),timing).log; \
	    echo "$(1): timing script failed, see $(2)/$(or $(strip $(6)),timing).log"; \
	    echo "$(1): FAILED"; exit 1; }
endef

.PHONY: synth pnr pnr-unit syn-unit

SYN_UNIT_PARAMS ?=
SYN_UNIT_TAG ?=
SYN_UNIT_DIR = $(SYN_BUILD)/unit/$(UNIT)$(if $(SYN_UNIT_TAG),-$(SYN_UNIT_TAG))
# SYN_UNIT_HIER=1: hierarchical synthesis (the flow's SYNTH_HIERARCHICAL), so that the flow's cell
# report (reports/.../synth_stat.txt) gives the cells of each submodule above the platform's keep
# size; the cell count and timing are those of the same netlist.
SYN_UNIT_HIER ?=
SYN_UNIT_VARS = VTM_UNIT=$(UNIT) $(if $(SYN_UNIT_HIER),SYNTH_HIERARCHICAL=1) \
  $(if $(strip $(SYN_UNIT_PARAMS)),VERILOG_TOP_PARAMS="$(strip $(SYN_UNIT_PARAMS))")
SYN_FP_DB = 2_floorplan.odb 2_floorplan.sdc unplaced
syn-unit:
	@test -n "$(UNIT)" || { echo "syn-unit: UNIT=<module> is required"; exit 1; }
	$(call syn_prepare,syn-unit $(UNIT),$(SYN_UNIT_DIR))
	$(call syn_run_flow,syn-unit $(UNIT),$(SYN_UNIT_DIR),unit,$(SYN_UNIT_VARS),floorplan)
	$(call syn_run_timing,syn-unit $(UNIT),$(SYN_UNIT_DIR),unit,$(SYN_UNIT_VARS),$(SYN_FP_DB))
	@syn/check_timing.sh "syn-unit $(UNIT)" $(SYN_UNIT_DIR)/timing.rpt setup

# make synth, bottom up (doc/synthesis.rst, "make synth"): the top's front end with the units of
# SYN_MACRO_UNITS as black boxes gives each unit's parameters (syn/macro_units.py params); then
# each of those units is synthesized once (hierarchically, keep size 10,000 as macro.mk) and the
# rest of the top with the units as black boxes, SYN_MACRO_PAR of these runs at a time, the
# longest first (make synth-units). make synth-link then joins the netlists (syn/macro_units.py
# link) into the top's 1_2_yosys.v, from which the flow makes its database (do-1_synth: that
# step alone, without the flow's dependencies, which would run Yosys again on the whole top if a
# source were newer than the front end's result), and times the whole block, with the cells of
# each unit instance. The units of SYN_MACRO_ABSTRACT (the lane: about 1.6 million cells each,
# four of them would not fit one database in the machine's memory) enter the top as a Liberty
# timing model per corner (syn/vtm_etm.tcl, OpenSTA's write_timing_model, which also reports
# their internal register-to-register paths, checked here) and a LEF abstract; their cells are
# counted from their own synthesis reports.
SYN_MACRO_DIR = $(SYN_BUILD)/macro
SYN_MACRO_UNITS ?= vtm_lane vtm_qr_engine vtm_rot_replay vtm_rz_dist vtm_dbg vtm_job_mgr \
  vtm_tile_buf vtm_wr_dma
SYN_MACRO_ABSTRACT ?= vtm_lane
SYN_MACRO_PAR ?= 4
SYN_MACRO_RES = results/asap7/vtm_top_macro/base
SYN_MACRO_RESD = $(SYN_MACRO_DIR)/$(SYN_MACRO_RES)
SYN_MACRO_BB = SYNTH_BLACKBOXES="$(SYN_MACRO_UNITS)"
SYN_MACRO_FE = $$PWD/$(SYN_MACRO_RES)/1_1_yosys_canonicalize.rtlil
SYN_MACRO_UNET_OF = $(SYN_MACRO_DIR)/units/$(1)/results/asap7/$(1)/base/1_2_yosys.v
SYN_MACRO_NETS = $(foreach u,$(filter-out $(SYN_MACRO_ABSTRACT),$(SYN_MACRO_UNITS)),\
  $(call SYN_MACRO_UNET_OF,$(u)))
SYN_MACRO_ABS = $(abspath $(SYN_MACRO_DIR))/abstract
SYN_MACRO_AVARS = VTM_ABSTRACT_LEFS="$(foreach u,$(SYN_MACRO_ABSTRACT),$(SYN_MACRO_ABS)/$(u).lef)" \
  VTM_ABSTRACT_WC_LIBS="$(foreach u,$(SYN_MACRO_ABSTRACT),$(SYN_MACRO_ABS)/$(u)_WC.lib)" \
  VTM_ABSTRACT_BC_LIBS="$(foreach u,$(SYN_MACRO_ABSTRACT),$(SYN_MACRO_ABS)/$(u)_BC.lib)"
SYN_MACRO_TVARS = VTM_TIMING_UNITS=$(abspath $(SYN_MACRO_DIR))/units/instances_timed.txt \
  $(SYN_MACRO_AVARS)
SYN_MACRO_DB = 1_synth.odb 1_synth.sdc unplaced
.PHONY: synth synth-units synth-link
synth: synth-units
	@$(MAKE) --no-print-directory synth-link

synth-units:
	$(call syn_prepare,synth,$(SYN_MACRO_DIR))
	@mkdir -p $(SYN_MACRO_DIR)/units
	$(call syn_run_flow,synth,$(SYN_MACRO_DIR),macro,$(SYN_MACRO_BB),$(SYN_MACRO_FE),frontend.log)
	@$(PYTHON) syn/macro_units.py params $(SYN_MACRO_RESD)/1_1_yosys_canonicalize.rtlil \
	  $(SYN_MACRO_DIR) $(SYN_MACRO_DIR)/units $(SYN_MACRO_UNITS) || { echo "synth: FAILED"; exit 1; }
	@$(MAKE) --no-print-directory -j $(SYN_MACRO_PAR) \
	  $(addprefix syn-macro-unit-,$(SYN_MACRO_UNITS)) syn-macro-top

# Timing model and LEF abstract of one unit of SYN_MACRO_ABSTRACT, at both corners (one at a
# time: a lane's netlist takes several GB in OpenSTA). Fails when OpenSTA fails or the report is
# incomplete; a failing register-to-register setup path inside the unit fails make synth-link at
# its end, after the top's timing report.
SYN_ETM_LIBS = $(shell cd $(SYN_MACRO_DIR) && $(call syn_flow,macro,,print-$(1)_LIB_FILES) \
  | sed -n 's/^$(1)_LIB_FILES: //p')
SYN_ETM_OUT = $(SYN_MACRO_ABS)/$*_$$c
syn-macro-abs-%:
	@for c in WC BC; do \
	  libs="$$(if [ $$c = WC ]; then echo '$(call SYN_ETM_LIBS,WC)'; \
	    else echo '$(call SYN_ETM_LIBS,BC)'; fi)"; \
	  test -n "$$libs" || { echo "synth: no $$c libraries from the flow"; exit 1; }; \
	  echo "synth: timing model of $* at $$c, log $(SYN_ETM_OUT).log"; \
	  VTM_ETM_LIBS="$$libs" VTM_ETM_NETLIST=$(call SYN_MACRO_UNET_OF,$*) VTM_ETM_CELL=$* \
	    VTM_ETM_PERIOD=2000 VTM_ETM_CORNER=$$c VTM_ETM_LIB_OUT=$(SYN_ETM_OUT).lib \
	    VTM_ETM_REPORT=$(SYN_ETM_OUT).rpt sta -no_init -exit syn/vtm_etm.tcl \
	    > $(SYN_ETM_OUT).log 2>&1 && grep -qx 'vtm_etm: complete' $(SYN_ETM_OUT).rpt \
	    || { tail -n 20 $(SYN_ETM_OUT).log; echo "synth: timing model of $* failed"; exit 1; }; \
	  grep -E '^vtm_etm: (cell|internal|violations)' $(SYN_ETM_OUT).rpt \
	    | sed 's/^vtm_etm:/synth: $*/'; \
	done
	@$(PYTHON) syn/macro_units.py lef $(SYN_MACRO_RESD)/1_1_yosys_canonicalize.rtlil $* \
	  $(SYN_MACRO_ABS)/$*.lef

synth-link:
	@test -f $(SYN_MACRO_RESD)/1_2_yosys.v || { echo "synth: no top netlist, run make synth"; \
	  echo "synth: FAILED"; exit 1; }
	@mkdir -p $(SYN_MACRO_ABS)
	@$(MAKE) --no-print-directory $(addprefix syn-macro-abs-,$(SYN_MACRO_ABSTRACT)) \
	  || { echo "synth: FAILED"; exit 1; }
	@test -f $(SYN_MACRO_RESD)/1_2_yosys_top.v \
	  || mv $(SYN_MACRO_RESD)/1_2_yosys.v $(SYN_MACRO_RESD)/1_2_yosys_top.v
	@$(PYTHON) syn/macro_units.py link $(foreach u,$(SYN_MACRO_ABSTRACT),--abstract $(u)) \
	  $(SYN_MACRO_RESD)/1_2_yosys_top.v $(SYN_MACRO_RESD)/1_2_yosys.v $(SYN_MACRO_DIR)/units \
	  $(SYN_MACRO_NETS) || { echo "synth: FAILED"; exit 1; }
	@grep -v -E '^($(subst $(eval) ,|,$(strip $(SYN_MACRO_ABSTRACT)))) ' \
	  $(SYN_MACRO_DIR)/units/instances.txt > $(SYN_MACRO_DIR)/units/instances_timed.txt
	$(call syn_run_flow,synth,$(SYN_MACRO_DIR),macro,$(SYN_MACRO_AVARS),do-1_synth,odb.log)
	$(call syn_run_timing,synth,$(SYN_MACRO_DIR),macro,$(SYN_MACRO_TVARS),$(SYN_MACRO_DB))
	@awk '$$2 == "unit" { print "synth: unit", $$3, $$4, "cells", $$6, "macros", $$8 }' \
	  $(SYN_MACRO_DIR)/timing.rpt
	@for u in $(SYN_MACRO_ABSTRACT); do \
	  n=$$(grep -c "^$$u " $(SYN_MACRO_DIR)/units/instances.txt); \
	  c=$$(awk '/=== design hierarchy ===/ { h = 1 } h && $$NF == "cells" { print $$1; exit }' \
	    $(SYN_MACRO_DIR)/units/$$u/reports/asap7/$$u/base/synth_stat.txt); \
	  test -n "$$c" || { echo "synth: no cell count of $$u"; echo "synth: FAILED"; exit 1; }; \
	  echo "synth: unit $$u $$n instance(s) of $$c cells each (its synthesis report; timed by" \
	    "its model at the top)"; \
	done
	@rc=0; syn/check_timing.sh synth $(SYN_MACRO_DIR)/timing.rpt setup || rc=1; \
	for u in $(SYN_MACRO_ABSTRACT); do for c in WC BC; do \
	  awk -v u=$$u -v c=$$c '$$2 == "internal" && $$4 == "setup" { n++; \
	    if ($$5 !~ /^-?[0-9.]+$$/ || $$5 < 0) { print "synth: " u " fails setup inside at " c; \
	    bad = 1 } } END { if (n != 1) { print "synth: no internal setup line of " u; bad = 1 } \
	    exit bad }' $(SYN_MACRO_ABS)/$${u}_$$c.rpt || rc=1; \
	done; done; \
	if [ $$rc -ne 0 ]; then echo "synth: FAILED"; exit 1; fi; echo "synth: PASSED"

# The steps of make synth run in parallel: the top without its units, and each unit with the
# parameters of its instances in the top.
SYN_MACRO_TOPNET = $$PWD/$(SYN_MACRO_RES)/1_2_yosys.v
# The top's own run is flat: the flow's choice of kept modules (keep_hierarchy -min_cost) stops
# on a black box ("Missing cost information on instanced blackbox"), and without the units the
# rest of the top is small.
SYN_MACRO_TOPV = $(SYN_MACRO_BB) SYNTH_HIERARCHICAL=0
.PHONY: syn-macro-top
syn-macro-top:
	$(call syn_run_flow,synth top,$(SYN_MACRO_DIR),macro,$(SYN_MACRO_TOPV),$(SYN_MACRO_TOPNET),top.log)
SYN_MACRO_UDIR = $(SYN_MACRO_DIR)/units/$*
SYN_MACRO_UVARS = VTM_UNIT=$* SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=10000 \
  VERILOG_TOP_PARAMS="$$(cat $(abspath $(SYN_MACRO_DIR))/units/$*.params)"
SYN_MACRO_UNET = $$PWD/results/asap7/$*/base/1_2_yosys.v
syn-macro-unit-%:
	@mkdir -p $(SYN_MACRO_UDIR)
	$(call syn_run_flow,synth $*,$(SYN_MACRO_UDIR),unit,$(SYN_MACRO_UVARS),$(SYN_MACRO_UNET))

SYN_TESTCHIP_DIR = $(SYN_BUILD)/testchip
SYN_TESTCHIP_LOGS = $(SYN_TESTCHIP_DIR)/logs/asap7/vtm_top_testchip/base
pnr:
	$(call syn_prepare,pnr,$(SYN_TESTCHIP_DIR))
	$(call syn_run_flow,pnr,$(SYN_TESTCHIP_DIR),testchip,,finish)
	$(call syn_run_timing,pnr,$(SYN_TESTCHIP_DIR),testchip,,6_final.odb 6_final.sdc routed)
	@syn/check_timing.sh pnr $(SYN_TESTCHIP_DIR)/timing.rpt signoff \
	  $(SYN_TESTCHIP_LOGS)/5_2_route.json

# make pnr-unit UNIT=<module>: the test chip is too large to route on the project's machines, so
# its units are laid out one at a time. The test-chip top's front end with the unit (and the other
# units of SYN_MACRO_UNITS, to keep it short) as black boxes gives the parameters of the unit's
# instances (syn/macro_units.py params, as make synth; the same at every instance, or the target
# stops); the unit then goes through the whole stock flow with those parameters
# (syn/config/pnr_unit.mk, syn/unit.sdc) in three calls of the flow (synthesis; floorplan,
# placement and clock tree; routing and finish), and is timed at both corners after routing,
# with the extracted parasitics and propagated clocks. Fails on a
# negative setup or hold slack at either corner, an unrouted net or a detailed-router violation.
#   PNR_UNIT_UTIL=<percent>   core utilisation (default 40)
#   PNR_UNIT_RESUME=1         keep the work folder of an interrupted run: the flow's own make
#                             redoes only the steps whose results are missing or out of date
#                             (a step cut off mid-way runs again from its start)
#   PNR_UNIT_STOP=cts         stop after the clock tree and time 4_cts.odb with parasitics
#                             estimated from the placement (timing_cts.rpt; checks setup and
#                             hold at both corners): an estimate for a run whose routing could
#                             not run, not a layout result
#   PNR_UNIT_SYN_LOCK=<file>, PNR_UNIT_ROUTE_LOCK=<file>
#                             run synthesis, and routing and finish, under flock of that file
#                             (for a shared machine; default none)
SYN_PNR_UNIT_DIR = $(SYN_BUILD)/pnr-unit/$(UNIT)
SYN_PNR_TOP_RES = results/asap7/vtm_top_testchip/base
SYN_PNR_FE = $$PWD/$(SYN_PNR_TOP_RES)/1_1_yosys_canonicalize.rtlil
SYN_PNR_BB = SYNTH_BLACKBOXES="$(sort $(SYN_MACRO_UNITS) $(UNIT))"
SYN_PNR_PARAMS = $(abspath $(SYN_PNR_UNIT_DIR))/params
SYN_PNR_VARS = VTM_UNIT=$(UNIT) VERILOG_TOP_PARAMS="$$(cat $(SYN_PNR_PARAMS)/$(UNIT).params)" \
  $(if $(PNR_UNIT_UTIL),PNR_UNIT_UTIL=$(PNR_UNIT_UTIL))
SYN_PNR_LOGS = $(SYN_PNR_UNIT_DIR)/logs/asap7/$(UNIT)/base
PNR_UNIT_RESUME ?=
PNR_UNIT_SYN_LOCK ?=
PNR_UNIT_ROUTE_LOCK ?=
SYN_PNR_LOCK = $(if $(1),flock $(1))
.PHONY: pnr-unit-params pnr-unit-selftest
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: UNIT=<module> is required"; exit 1; }
	@if [ -n "$(PNR_UNIT_RESUME)" ] && [ -s $(SYN_PNR_PARAMS)/$(UNIT).params ]; then \
	  echo "pnr-unit $(UNIT): resuming in $(SYN_PNR_UNIT_DIR)"; \
	else $(MAKE) --no-print-directory pnr-unit-params; fi
	@echo "pnr-unit $(UNIT): parameters $$(cat $(SYN_PNR_PARAMS)/$(UNIT).params)"
	$(call syn_run_flow,pnr-unit $(UNIT),$(SYN_PNR_UNIT_DIR),pnr_unit,$(SYN_PNR_VARS),synth,\
	  synth.log,$(call SYN_PNR_LOCK,$(PNR_UNIT_SYN_LOCK)))
	$(call syn_run_flow,pnr-unit $(UNIT),$(SYN_PNR_UNIT_DIR),pnr_unit,$(SYN_PNR_VARS),cts,\
	  place.log)
ifeq ($(PNR_UNIT_STOP),cts)
	$(call syn_run_timing,pnr-unit $(UNIT) (clock tree),$(SYN_PNR_UNIT_DIR),pnr_unit,\
	  $(SYN_PNR_VARS),4_cts.odb 4_cts.sdc placed,timing_cts)
	@syn/check_timing.sh "pnr-unit $(UNIT) (clock tree, not routed)" \
	  $(SYN_PNR_UNIT_DIR)/timing_cts.rpt placed
else
	$(call syn_run_flow,pnr-unit $(UNIT),$(SYN_PNR_UNIT_DIR),pnr_unit,$(SYN_PNR_VARS),finish,\
	  route.log,$(call SYN_PNR_LOCK,$(PNR_UNIT_ROUTE_LOCK)))
	$(call syn_run_timing,pnr-unit $(UNIT),$(SYN_PNR_UNIT_DIR),pnr_unit,$(SYN_PNR_VARS),\
	  6_final.odb 6_final.sdc routed)
	@syn/check_timing.sh "pnr-unit $(UNIT)" $(SYN_PNR_UNIT_DIR)/timing.rpt signoff \
	  $(SYN_PNR_LOGS)/5_2_route.json
endif

# The first step of make pnr-unit: an empty work folder, the test chip's front end and the
# unit's parameters.
pnr-unit-params:
	$(call syn_prepare,pnr-unit $(UNIT),$(SYN_PNR_UNIT_DIR))
	$(call syn_run_flow,pnr-unit $(UNIT),$(SYN_PNR_UNIT_DIR),testchip,$(SYN_PNR_BB),\
	  $(SYN_PNR_FE),frontend.log)
	@set -o pipefail; $(PYTHON) syn/macro_units.py params \
	  $(SYN_PNR_UNIT_DIR)/$(SYN_PNR_TOP_RES)/1_1_yosys_canonicalize.rtlil $(SYN_PNR_UNIT_DIR) \
	  $(SYN_PNR_PARAMS) $(UNIT) | sed 's/^macro_units:/pnr-unit $(UNIT): test chip:/' \
	  && test -s $(SYN_PNR_PARAMS)/$(UNIT).params || { echo "pnr-unit $(UNIT): FAILED"; exit 1; }

# make pnr-unit-selftest UNIT=<module>, after make pnr-unit: syn/check_timing.sh on broken
# copies of the unit's routed report and metrics (syn/check_timing_selftest.sh), each of which
# it must fail. Folder $(SYN_PNR_UNIT_DIR)/selftest.
pnr-unit-selftest:
	@test -n "$(UNIT)" || { echo "pnr-unit-selftest: UNIT=<module> is required"; exit 1; }
	@syn/check_timing_selftest.sh $(SYN_PNR_UNIT_DIR)/timing.rpt $(SYN_PNR_LOGS)/5_2_route.json \
	  $(SYN_PNR_UNIT_DIR)/selftest

# make synth-cdc-selftest: the crossing check of syn/vtm_timing.tcl and syn/check_timing.sh on
# the test design vtm_cdc_st_top (syn/config/cdc_selftest.mk, syn/vtm.sdc), a few thousand
# cells: the design as it is (synthesis, timing before placement) must pass; three copies, each
# with one planted unsynchronised path (syn/cdc_selftest.sh plant), must fail on an unbounded
# crossing path; the design after its clock tree, timed with recovery and removal checks, must
# pass with syn/vtm.sdc and fail with a copy of it less test_mode_i's exception. Folder
# $(SYN_CST_DIR), one subfolder per case. A synthesis or timing run that fails stops the target.
SYN_CST_DIR = $(SYN_BUILD)/cdc-selftest
SYN_CST_PLANTS = core_to_apb apb_to_core into_capture
SYN_CST_VARS = VTM_ST_COPIES="$$(cat $(abspath $(SYN_CST_DIR))/$*/copies.txt)"
SYN_CST_CHECK = syn/check_timing.sh "synth-cdc-selftest $(1)" $(SYN_CST_DIR)/$(2).rpt $(3) \
  > $(SYN_CST_DIR)/$(2).check 2>&1; echo $$? > $(SYN_CST_DIR)/$(2).check.rc
.PHONY: synth-cdc-selftest
synth-cdc-selftest:
	$(call syn_prepare,synth-cdc-selftest,$(SYN_CST_DIR))
	@for c in design $(SYN_CST_PLANTS); do \
	  $(MAKE) --no-print-directory syn-cst-case-$$c || { echo "synth-cdc-selftest: FAILED"; \
	    exit 1; }; done
	@$(MAKE) --no-print-directory syn-cst-placed || { echo "synth-cdc-selftest: FAILED"; exit 1; }
	@syn/cdc_selftest.sh verdict $(SYN_CST_DIR)

syn-cst-case-%:
	@syn/cdc_selftest.sh plant $* $(SYN_CST_DIR)/$*
	$(call syn_run_flow,synth-cdc-selftest $*,$(SYN_CST_DIR)/$*,cdc_selftest,$(SYN_CST_VARS),synth)
	$(call syn_run_timing,synth-cdc-selftest $*,$(SYN_CST_DIR)/$*,cdc_selftest,$(SYN_CST_VARS),\
	  1_synth.odb 1_synth.sdc unplaced)
	@$(call SYN_CST_CHECK,$*,$*/timing,setup)

# (The timing script reads its constraints from the results folder: both are copied there.)
SYN_CST_PDIR = $(SYN_CST_DIR)/design
SYN_CST_PRES = $(SYN_CST_PDIR)/results/asap7/vtm_cdc_st_top/base
syn-cst-placed:
	$(call syn_run_flow,synth-cdc-selftest placed,$(SYN_CST_PDIR),cdc_selftest,,cts,cts.log)
	@cp syn/vtm.sdc $(SYN_CST_PRES)/vtm_source.sdc
	@syn/cdc_selftest.sh nonexc syn/vtm.sdc $(SYN_CST_PRES)/vtm_noexc.sdc
	$(call syn_run_timing,synth-cdc-selftest placed,$(SYN_CST_PDIR),cdc_selftest,,\
	  4_cts.odb vtm_source.sdc placed,timing_placed)
	$(call syn_run_timing,synth-cdc-selftest placed_noexc,$(SYN_CST_PDIR),cdc_selftest,,\
	  4_cts.odb vtm_noexc.sdc placed,timing_placed_noexc)
	@$(call SYN_CST_CHECK,placed,design/timing_placed,placed)
	@$(call SYN_CST_CHECK,placed_noexc,design/timing_placed_noexc,placed)
