# Discarded-path unit and last-level/LLR unit of the detection lane: lint and elaboration tops,
# and the synthesis and timing run of the last-level/LLR unit. Their files
# (rtl/lane/vtm_dp_*.sv, rtl/lane/vtm_llr_*.sv, the packages vtm_dp_pkg and vtm_llr_pkg first)
# are listed in rtl/lane/lane.f; the bound checkers are dv/checkers/vtm_dp_unit_chk.sv and
# dv/checkers/vtm_llr_unit_chk.sv with their bind files (dv/checkers/lane_dp_llr_chk.f).
#   make syn-lane-llr  synthesis of vtm_llr_unit (K_MAX = 16, 256-QAM) with the OpenROAD flow
#                      scripts in FLOW_HOME, platform asap7, syn/lane/llr_config.mk and
#                      syn/lane/constraint.sdc (2 ns), then a timing report of the synthesized
#                      netlist at both corners (ideal clock, data pins only) in
#                      $(BUILD)/rtl-lane-dp/syn/timing.rpt, checked by syn/check_timing.sh
#                      (fails on negative setup slack). A missing tool, a failed step or an
#                      incomplete report fails the target.
#   make syn-lane-llr SYN_LLR_HIER=1
#                      the same unit synthesized hierarchically as make synth builds the lane
#                      (the flow's SYNTH_HIERARCHICAL=1, SYNTH_MINIMUM_KEEP_SIZE=SYN_LLR_KEEP,
#                      default 10,000: submodules above the keep size stay separate modules and
#                      are not optimised across their boundaries), in
#                      $(BUILD)/rtl-lane-dp/syn-hier; the flow's cell report
#                      (reports/asap7/vtm_llr_unit/base/synth_stat.txt there) gives the cells of
#                      each kept submodule.
#   make stat-lane-dp  flip-flop, operator and multiplexer bits of vtm_dp_unit per kind of
#                      submodule, counted in the elaborated RTL by Yosys (no synthesis)
LINT_TOPS += vtm_dp_unit vtm_llr_unit
ELAB_TOPS += vtm_dp_unit vtm_llr_unit

SYN_LLR_HIER ?=
SYN_LLR_KEEP ?= 10000
SYN_LLR_WORK = $(CURDIR)/$(BUILD)/rtl-lane-dp/$(if $(SYN_LLR_HIER),syn-hier,syn)
SYN_LLR_CONFIG = $(CURDIR)/syn/lane/llr_config.mk
SYN_LLR_CORES ?= 2
SYN_LLR_VARS = $(if $(SYN_LLR_HIER),SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=$(SYN_LLR_KEEP))
SYN_LLR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL -u MAKEOVERRIDES TMPDIR=/tmp \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$(SYN_LLR_WORK) \
  DESIGN_CONFIG=$(SYN_LLR_CONFIG) NUM_CORES=$(SYN_LLR_CORES) $(SYN_LLR_VARS)

.PHONY: syn-lane-llr
syn-lane-llr:
	@for tool in yosys openroad; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "syn-lane-llr: $$tool not found"; \
	    echo "syn-lane-llr: FAILED"; exit 1; }; \
	done
	@test -f $(FLOW_HOME)/Makefile || { echo "syn-lane-llr: no flow in $(FLOW_HOME)"; \
	  echo "syn-lane-llr: FAILED"; exit 1; }
	@rm -rf $(SYN_LLR_WORK) && mkdir -p $(SYN_LLR_WORK)
	@echo "syn-lane-llr: synthesis, log $(SYN_LLR_WORK)/flow.log"
	@$(SYN_LLR_FLOW) synth > $(SYN_LLR_WORK)/flow.log 2>&1 \
	  || { tail -n 30 $(SYN_LLR_WORK)/flow.log; echo "syn-lane-llr: FAILED"; exit 1; }
	@echo "syn-lane-llr: timing, log $(SYN_LLR_WORK)/timing.log"
	@cd $(SYN_LLR_WORK) && VTM_TIMING_ODB=1_synth.odb \
	  VTM_TIMING_SDC=1_synth.sdc VTM_TIMING_STAGE=unplaced \
	  VTM_TIMING_REPORT=$(SYN_LLR_WORK)/timing.rpt \
	  $(SYN_LLR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/vtm_timing.tcl \
	  RUN_LOG_NAME_STEM=timing_lane_llr > $(SYN_LLR_WORK)/timing.log 2>&1 \
	  || { tail -n 30 $(SYN_LLR_WORK)/timing.log; echo "syn-lane-llr: FAILED"; exit 1; }
	@syn/check_timing.sh syn-lane-llr $(SYN_LLR_WORK)/timing.rpt setup

# make stat-lane-dp: word-level size of vtm_dp_unit at its default (macro-cell) parameters,
# before technology mapping, per kind of submodule: Yosys read_slang with the hierarchy kept,
# proc, opt, memory (FIFO storage mapped to flip-flops), wreduce, opt, stat -width; then per
# kind (module, and for vtm_fifo the instance) the instances, the flip-flop bits (registers and
# storage), the operator bits of adders, subtractors, negations and compares, the multiplexer
# bits (2:1 and parallel) and the multipliers. It is a count of the elaborated RTL, each module
# alone (no constant crosses a module boundary), not of asap7 cells (make syn-unit
# UNIT=vtm_dp_unit SYN_UNIT_HIER=1 gives those); report $(BUILD)/rtl-lane-dp/stat.rpt. Fails
# when Yosys fails or the report has no module of the unit.
STAT_DP_DIR = $(BUILD)/rtl-lane-dp
# The report's rows: a module section "=== <module>$<instance path> ===" of stat (the unit's own
# section has no "$"); a FIFO is named by its instance (u_<name>_fifo).
define STAT_DP_AWK
/^=== / { mod = $$2; k = mod; sub(/\$$.*/, "", k); sub(/^vtm_/, "", k);
  if (k == "fifo") { i = mod; sub(/.*\./, "", i); sub(/^u_/, "", i); sub(/_fifo$$/, "", i);
    k = "fifo " i }
  if (k == "design") { k = "" } else { n[k]++; if (!(k in seen)) { seen[k] = 1; ord[++no] = k } }
  next }
k != "" && $$1 ~ /^[0-9]+$$/ && $$2 ~ /^\$$/ { c = $$2; w = c; sub(/.*_/, "", w);
  sub(/_[0-9]+$$/, "", c);
  if (c ~ /^\$$(a|s|al)?dff/ || c ~ /^\$$sdffc?e/) { ff[k] += $$1 * w }
  else if (c ~ /^\$$(add|sub|neg|lt|le|gt|ge)$$/) { ar[k] += $$1 * w }
  else if (c ~ /^\$$p?mux$$/) { mx[k] += $$1 * w }
  else if (c == "$$mul") { mu[k] += $$1 } }
END { if (no == 0) exit 1;
  printf "%-12s %5s %10s %10s %10s %5s\n", "kind", "inst", "flop bits", "arith bits",
    "mux bits", "mul";
  for (j = 1; j <= no; j++) { k = ord[j]; tf += ff[k]; ta += ar[k]; tx += mx[k]; tm += mu[k];
    printf "%-12s %5d %10d %10d %10d %5d\n", k, n[k], ff[k], ar[k], mx[k], mu[k] }
  printf "%-12s %5s %10d %10d %10d %5d\n", "total", "", tf, ta, tx, tm }
endef
export STAT_DP_AWK
.PHONY: stat-lane-dp
stat-lane-dp:
	@mkdir -p $(STAT_DP_DIR)
	@$(YOSYS) -q -l $(STAT_DP_DIR)/stat.log -p "read_slang -D SYNTHESIS --keep-hierarchy \
	  --ignore-assertions -f $(RTL_F) --top vtm_dp_unit; hierarchy -top vtm_dp_unit; proc; \
	  opt -fast; memory; opt -fast; wreduce; opt_clean; tee -q -o $(STAT_DP_DIR)/stat.txt \
	  stat -width" || { echo "stat-lane-dp: Yosys failed, see $(STAT_DP_DIR)/stat.log"; \
	  echo "stat-lane-dp: FAILED"; exit 1; }
	@awk "$$STAT_DP_AWK" $(STAT_DP_DIR)/stat.txt > $(STAT_DP_DIR)/stat.rpt \
	  || { echo "stat-lane-dp: no module of vtm_dp_unit in the report"; \
	  echo "stat-lane-dp: FAILED"; exit 1; }
	@cat $(STAT_DP_DIR)/stat.rpt
