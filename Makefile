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

# Shared compile flags for Verilator simulations (no -march=native anywhere).
VL_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -CFLAGS -O1 -CFLAGS -std=c++17

PKG_F := rtl/pkg/pkg.f

# Filled by the fragments.
TESTS :=
LINT_TOPS :=
ELAB_TOPS :=
RTL_F := rtl/vtm.f

include $(sort $(wildcard dv/mk/*.mk))

.PHONY: lint lint-verilator lint-slang lint-format elab test clean
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@test -n "$(LINT_TOPS)" || { echo "lint: no lint tops defined"; exit 1; }
	@set -e; for t in $(LINT_TOPS); do \
	  echo "verilator lint: $$t"; \
	  $(VERILATOR) --lint-only -Wall lint/verilator.vlt -f $(RTL_F) --top-module $$t; \
	done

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
	@set -e; for t in $(LINT_TOPS); do \
	  echo "slang lint: $$t"; \
	  $(SLANG) $(SLANG_FLAGS) -f $(RTL_F) --top $$t; \
	done

FORMAT_FILES = $(shell git ls-files '*.sv' '*.svh' 2>/dev/null)
lint-format:
	@test -n "$(FORMAT_FILES)" || { echo "lint-format: no files"; exit 1; }
	@bad=0; for f in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) $(VFMT_FLAGS) --verify $$f >/dev/null 2>&1 || \
	    { echo "verible format: $$f differs"; bad=1; }; \
	done; test $$bad -eq 0 && echo "verible format: ok"

elab:
	@test -n "$(ELAB_TOPS)" || { echo "elab: no elaboration tops defined"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@set -e; for t in $(ELAB_TOPS); do \
	  echo "yosys elab: $$t"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$t.log -p "read_slang -f $(RTL_F) --top $$t; \
	    hierarchy -check -top $$t; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert -noinit" || { echo "elab: $$t failed, see $(BUILD)/elab/$$t.log"; exit 1; }; \
	done; echo "yosys elab: ok"

test:
	@test -n "$(TESTS)" || { echo "test: no tests defined"; exit 1; }
	@$(PYTHON) dv/scripts/run_suite.py --jobs $(JOBS) --build $(BUILD) \
	  --known dv/known_failures.txt $(TESTS)

clean:
	rm -rf $(BUILD)
