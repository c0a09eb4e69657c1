# Mutation run (dv/scripts/vtm_mutants.py, fault table dv/mutants/vtm_mutants.tsv): one-line
# faults of the RTL, deliberate test bugs, each applied to a copy of the committed tree in
# $(BUILD)/mutants/<id>/src and run against the tests its row names (in that copy, its own
# build). A fault is killed when one of its tests fails in simulation (a check, an assertion or
# the cycle watchdog); a build error, a fault whose old text is not found once, or a wall-clock
# time-out (MUT_TIMEOUT seconds per test) is no kill. The target fails unless every drawn fault
# is killed; $(BUILD)/mutants/report.tsv has one line per fault.
#   make mutants             MUT_COUNT faults drawn with shuf from the fixed seed MUT_SEED
#   make mutant-<id>         one fault of the table
#   make mutants-check       every fault of the table applies to the tree (text found once)
# The top-level simulators of a copy are large builds and the lane testbenches lane builds: each
# runs under the lock setting of dv/mk/coverage.mk (COV_LARGE_WRAP, the command that takes the
# machine's large-build lock, and the lane-build lock COV_LANE_LOCK).
MUT_TABLE := dv/mutants/vtm_mutants.tsv
MUT_SCRIPT := dv/scripts/vtm_mutants.py
MUT_DIR = $(BUILD)/mutants
MUT_COUNT ?= 30
MUT_SEED ?= 20261219
MUT_JOBS ?= 4
MUT_TIMEOUT ?= 3600
MUT_WRAPS = --large-wrap '$(COV_LARGE_WRAP)' \
  --lane-wrap '$(if $(COV_LANE_LOCK),flock $(COV_LANE_LOCK))'

.PHONY: mutants mutants-check
mutants:
	@mkdir -p $(MUT_DIR)
	@ids=$$($(PYTHON) $(MUT_SCRIPT) draw --table $(MUT_TABLE) --count $(MUT_COUNT) \
	  --seed $(MUT_SEED) --out $(MUT_DIR)) || exit 1; echo "mutants drawn: $$ids"; \
	$(PYTHON) $(MUT_SCRIPT) run --table $(MUT_TABLE) --out $(MUT_DIR) --jobs $(MUT_JOBS) \
	  --timeout $(MUT_TIMEOUT) $(MUT_WRAPS) --ids $$ids

mutant-%:
	@mkdir -p $(MUT_DIR)
	@$(PYTHON) $(MUT_SCRIPT) run --table $(MUT_TABLE) --out $(MUT_DIR) --jobs 1 \
	  --timeout $(MUT_TIMEOUT) $(MUT_WRAPS) --ids $*

mutants-check:
	@$(PYTHON) $(MUT_SCRIPT) check --table $(MUT_TABLE)
