# Vantage-MIMO build entry points. Each unit and test adds itself through a fragment in dv/mk/.
#   make lint   Verilator -Wall and slang on every lint top, Verible format check
#   make elab   Yosys (read_slang) on every elaboration top: no latch, loop, undriven or
#               multiply driven net
#   make test   every self-checking test in TESTS, fixed seeds, summary line at the end
SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
VFMT_FLAGS := --column_limit=100 --indentation_spaces=2
PYTHON ?= python3
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

# Shared compile flags for Verilator simulations (no -march=native anywhere). The C++ optimisation
# is set per file class through the variables of Verilator's makefile: the code that runs every
# cycle (OPT_FAST) and Verilator's run-time library (OPT_GLOBAL) at -O1; the code that runs once
# (OPT_SLOW: constructors, the random initial state, the settle at time 0) at -O0, which
# compiles in about 40 % of the -O1 time. -Og for the per-cycle code compiled a lane testbench
# 25 % faster but ran its tests 27 to 30 % slower; -Os took twice the -O1 time.
VL_OPT_FAST ?= -O1
VL_OPT_SLOW ?= -O0
VL_OPT_GLOBAL ?= -O1
# VL_SIM_BASE: the same without the build (a rule that compiles the C++ itself uses it with
# --cc --exe --main).
VL_SIM_BASE = --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -CFLAGS -std=c++17 $(VL_COV_FLAGS)
# Code coverage (make coverage, dv/mk/coverage.mk): COVERAGE=1 builds every simulator with
# Verilator's line and branch coverage points, and vl_cov_run, $(1) the test, gives each unit
# test's run its own data file (the top-level tests write theirs in their run folders).
COVERAGE ?= 0
VL_COV_FLAGS = $(if $(filter 1,$(COVERAGE)),--coverage-line)
vl_cov_run = $(if $(filter 1,$(COVERAGE)),\
  +verilator+coverage+file+$(abspath $(BUILD))/cov-data/$(1).dat)
VL_SIM_FLAGS = --binary $(VL_SIM_BASE) \
  -MAKEFLAGS OPT_FAST=$(VL_OPT_FAST) -MAKEFLAGS OPT_SLOW=$(VL_OPT_SLOW) \
  -MAKEFLAGS OPT_GLOBAL=$(VL_OPT_GLOBAL)

PKG_F := rtl/pkg/pkg.f

# Filled by the fragments.
TESTS :=
# make test first builds the simulators that several tests share (TEST_BUILDS: the top level in
# both configurations, the lane, tile-buffer, QR-engine and replay testbenches in each of their
# parameter sets; each fragment adds its own), TEST_BUILD_PAR of them at a time (at most JOBS),
# in the order listed (the macro-cell top, the longest, first), each with its own compile jobs,
# then runs the suite. Each simulator is built once: the tests' own build steps find it up to
# date. Without this stage the suite's workers would wait on the lock of a build that another
# test had started, and a core would stay idle meanwhile.
# The macro-cell top build gets all of JOBS; TEST_BUILD_JOBS, half of JOBS, is the test chip's.
TEST_BUILDS :=
TEST_BUILD_PAR ?= $(shell echo $$(( $(JOBS) < 4 ? $(JOBS) : 4 )))
TEST_BUILD_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
# The suite starts these first, in this order (the longest runs, CPU seconds measured alone;
# then the rest in TESTS order), so that no long test starts last.
SUITE_FIRST := top_dbg_trace top_replay_store_full top_errors top_latency top_random_jobs \
  top_dbg_capture top_replay_random top_dbg_cost_g12 top_dbg_trace_err top_dbg_cost top_dbg_step \
  top_unaligned top_replay_rd_err \
  top_dbg_counters top_backpressure top_throughput top_ring_drain top_ring_wrr tb_lane_interval
LINT_TOPS :=
ELAB_TOPS :=
RTL_F := rtl/vtm.f

include $(sort $(wildcard dv/mk/*.mk))

.PHONY: lint lint-verilator lint-slang lint-format elab test clean
lint: lint-verilator lint-slang lint-format

# Each lint top is a target of its own (lint-verilator-<top>, lint-slang-<top>), so that make
# lint runs them in parallel (LINT_JOBS at a time, default JOBS); the result is the same as one
# after the other.
LINT_JOBS ?= $(JOBS)
# The longest first: the two configuration tops, then the units.
LINT_FIRST := vtm_top_macro vtm_top_testchip
LINT_ORDER = $(filter $(LINT_FIRST),$(LINT_TOPS)) $(filter-out $(LINT_FIRST),$(LINT_TOPS))
lint-verilator:
	@test -n "$(LINT_TOPS)" || { echo "lint: no lint tops defined"; exit 1; }
	@$(MAKE) --no-print-directory -j $(LINT_JOBS) $(addprefix lint-verilator-,$(LINT_ORDER))

lint-verilator-%:
	@echo "verilator lint: $*"
	@$(VERILATOR) --lint-only -Wall lint/verilator.vlt -f $(RTL_F) --top-module $* \
	  || { echo "verilator lint: $* failed"; exit 1; }

# slang: every warning is an error, with these waivers:
#   unused-def: the file list holds every module of the block, a lint top uses only some;
#   unused-package-parameter, unused-package-typedef, unused-package-subroutine: a package holds
#   the definitions (and functions) of several units, a lint top uses only some;
#   unused-but-set-variable: outputs of common cells that a user leaves unread on purpose (fill
#   counts, a ready that cannot fall by construction); Verilator -Wall still reports every unused
#   signal, and each such site carries a lint_off with its reason.
SLANG_FLAGS := --quiet -Weverything -Werror -Wno-unused-def -Wno-unused-package-parameter \
  -Wno-unused-package-typedef -Wno-unused-package-subroutine -Wno-unused-but-set-variable
lint-slang:
	@test -n "$(LINT_TOPS)" || { echo "lint: no lint tops defined"; exit 1; }
	@$(MAKE) --no-print-directory -j $(LINT_JOBS) $(addprefix lint-slang-,$(LINT_ORDER))

lint-slang-%:
	@echo "slang lint: $*"
	@$(SLANG) $(SLANG_FLAGS) -f $(RTL_F) --top $* || { echo "slang lint: $* failed"; exit 1; }

FORMAT_FILES = $(shell git ls-files '*.sv' '*.svh' 2>/dev/null)
lint-format:
	@test -n "$(FORMAT_FILES)" || { echo "lint-format: no files"; exit 1; }
	@bad=0; for f in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) $(VFMT_FLAGS) --verify $$f >/dev/null 2>&1 || \
	    { echo "verible format: $$f differs"; bad=1; }; \
	done; test $$bad -eq 0 && echo "verible format: ok"

# Elaboration check (Yosys, read_slang): no latch cell, and `check -assert` (no combinational
# loop, no wire with two or more drivers, no used wire without a driver) over the whole design.
#   - A unit top (every ELAB_TOPS entry but the configuration tops) is elaborated flat
#     (read_slang flattens), proc, opt_clean, then the latch select and check on the flat netlist.
#   - The macro-cell top (ELAB_HIER_TOPS, vtm_top_macro; flat it needs about 9 GB) is checked
#     without flattening it whole (dv/scripts/vtm_elab.py): step 0 elaborates it with one module
#     per instance and merges the modules that are identical (the four lanes become one), step 1
#     runs the latch select and check in each module, which finds latches,
#     conflicting drivers (also two submodule outputs on one wire of the parent), undriven wires
#     and loops inside a module; step 2 reduces each module, from the leaves up, to its
#     combinational port-to-port skeleton and checks each parent with its children's skeletons
#     flattened in, which finds every combinational loop through module boundaries, up to the
#     top. An unconnected input port of an instance is no Yosys finding in step 1; Verilator
#     -Wall (PINMISSING) and slang -Weverything report it in make lint.
#   - The test-chip top (vtm_top_testchip) stays flat: the same modules, one lane and one engine,
#     about 1.7 GB.
#   - make elab-selftest runs the same script on two small designs that it writes (two identical
#     instances, which step 0 must merge, one with a loop through two levels of hierarchy, and
#     the same design with the path broken by a flip-flop): the first must fail with a loop
#     found, the second pass. make elab includes it.
# Each top is a target of its own (elab-<top>), run ELAB_JOBS at a time (default JOBS).
ELAB_JOBS ?= $(JOBS)
ELAB_HIER_TOPS ?= vtm_top_macro
# The longest first (make -j starts the targets in this order): the macro-cell top, the
# test-chip top, the lane, then the others.
ELAB_FIRST := vtm_top_macro vtm_top_testchip vtm_lane
ELAB_ORDER = $(filter $(ELAB_FIRST),$(ELAB_TOPS)) $(filter-out $(ELAB_FIRST),$(ELAB_TOPS))
elab:
	@test -n "$(ELAB_TOPS)" || { echo "elab: no elaboration tops defined"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -j $(ELAB_JOBS) $(addprefix elab-,$(ELAB_ORDER)) elab-selftest
	@echo "yosys elab: ok"

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "yosys elab: $*"
	@t0=$$(date +%s); if [ -n "$(filter $*,$(ELAB_HIER_TOPS))" ]; then \
	  $(PYTHON) dv/scripts/vtm_elab.py --top $* --filelist $(RTL_F) --out $(BUILD)/elab/$* \
	    || { echo "elab: $* failed, see $(BUILD)/elab/$*/"; exit 1; }; \
	else \
	  $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -f $(RTL_F) --top $*; \
	    hierarchy -check -top $*; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert -noinit" || { echo "elab: $* failed, see $(BUILD)/elab/$*.log"; exit 1; }; \
	fi; echo "yosys elab: $* ok ($$(( $$(date +%s) - t0 )) s)"

.PHONY: elab-selftest
elab-selftest:
	@$(PYTHON) dv/scripts/vtm_elab.py --selftest $(BUILD)/elab/selftest

# TEST_RUN and TEST_BUILD_RUN are TESTS and TEST_BUILDS, or the part of them that COV_PART
# names (make coverage in parts, dv/mk/coverage.mk); without COV_PART they are the same.
test:
	@test -n "$(TEST_RUN)" || { echo "test: no tests defined"; exit 1; }
	@t0=$$(date +%s); $(if $(strip $(TEST_BUILD_RUN)),$(MAKE) --no-print-directory \
	  -j $(TEST_BUILD_PAR) DV_TOP_JOBS_macro=$(JOBS) DV_TOP_JOBS_testchip=$(TEST_BUILD_JOBS) \
	  $(TEST_BUILD_RUN),true) \
	  || { echo "test: a shared simulator build failed"; echo "0 passed, 1 failed"; exit 1; }; \
	  echo "test: shared simulators built in $$(( $$(date +%s) - t0 )) s"
	@$(PYTHON) dv/scripts/run_suite.py --jobs $(JOBS) --build $(BUILD) \
	  --known dv/known_failures.txt --first "$(SUITE_FIRST)" $(TEST_RUN)

clean:
	rm -rf $(BUILD)
