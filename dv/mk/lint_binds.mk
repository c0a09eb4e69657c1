# Bind check, part of make lint (lint/vtm_bind_lint.py): every simulator build of make test
# (TEST_BUILDS, its Verilator command taken from make -n) and every proof file of dv/formal is
# elaborated with slang as one compilation unit behind `default_nettype none, so that a bind
# port connected to a name its target module does not have (an implicit net, which Verilator
# and slang otherwise create without a word) fails make lint. Builds that are not in
# TEST_BUILDS (the netlist and coverage simulations) are not checked.
#   make lint-binds
BIND_LINT_TARGETS = $(filter-out common-rt,$(TEST_BUILDS))
BIND_LINT_SBY = $(sort $(wildcard dv/formal/*.sby))

.PHONY: lint-binds
lint-binds:
	@test -n "$(strip $(BIND_LINT_TARGETS))" || { echo "bind lint: no builds"; exit 1; }
	@$(PYTHON) lint/vtm_bind_lint.py --make "$(MAKE)" --make-arg BUILD=$(BUILD) \
	  --verilator $(VERILATOR) --slang $(SLANG) --nettype lint/vtm_bind_lint_nettype.svh \
	  $(addprefix --sby ,$(BIND_LINT_SBY)) $(BIND_LINT_TARGETS) \
	  || { echo "bind lint failed"; exit 1; }

lint: lint-binds
