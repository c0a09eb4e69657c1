# Code coverage of the design: every simulator of make test built with Verilator's line and
# branch coverage points (COVERAGE=1, the Makefile's VL_COV_FLAGS) in $(COV_BUILD), the whole
# make test suite run on them (each unit test writes $(COV_BUILD)/cov-data/<test>.dat, each
# top-level test its run folder's coverage.dat), and the points summed per unit of rtl/ by
# dv/scripts/vtm_cov.py with the exclusions of dv/coverage/exclusions.tsv (code that cannot be
# reached in the shipped configurations, each with its reason).
#   make coverage          build, run the suite, report; fails when a test fails, when a data
#                          file can't be read, when a design file with code or a unit has no
#                          data, when an exclusion names no point or a point that counted, or
#                          when a unit is below COV_TARGET % of its lines or of its branches
#   make coverage-report   the report of the data there is ($(COV_BUILD)/report: coverage.rst
#                          the per-unit table and the files below the target, files.txt per
#                          file, missed/<unit>.txt each line and branch not hit,
#                          exclusions.txt the points each exclusion removed)
COV_BUILD ?= $(BUILD)/cov
COV_TARGET ?= 90
COV_EXCL := dv/coverage/exclusions.tsv
# The coverage builds of the two top-level configurations are large builds: under COVERAGE=1
# each runs under the machine's lock of large builds (COV_LARGE_LOCK, one such build at a time,
# held for the build only, not for the tests), the test chip's after the macro cell's
# (dv/mk/dv_top.mk); the lane testbench builds take the lane-build lock (COV_LANE_LOCK). Empty
# names take no lock. COV_LARGE_WRAP is the command that runs a large build under that lock:
# by default flock on COV_LARGE_LOCK; a machine whose large builds wait in a queue of their own
# gives its queue's command instead (COV_LARGE_WRAP=<command>, which runs its arguments when
# their turn comes and holds the same lock). make mutants uses the same setting for its
# top-level builds (dv/mk/mutants.mk). make coverage gives the test chip's build all of JOBS, as
# the macro cell's (the two no longer build side by side).
COV_LARGE_LOCK ?= /tmp/vtm-large.lock
COV_LARGE_WRAP ?= $(if $(COV_LARGE_LOCK),flock $(COV_LARGE_LOCK))
COV_LANE_LOCK ?= /tmp/vtm-lane-build.lock
DV_TOP_BUILD_WRAP = $(if $(filter 1,$(COVERAGE)),$(COV_LARGE_WRAP))
TB_LANE_BUILD_WRAP = $(if $(filter 1,$(COVERAGE)),$(if $(COV_LANE_LOCK),flock $(COV_LANE_LOCK)))

# In parts (when the whole suite does not fit one sitting): make coverage-part COV_PART=units
# (every test but the top-level ones, with their simulators) and COV_PART=top (the top-level
# tests and their two builds), into the same COV_BUILD, then make coverage-report, which merges
# the data of both. Neither part clears the data of the other.
TEST_RUN = $(if $(filter units,$(COV_PART)),$(filter-out top_%,$(TESTS)),$(if \
  $(filter top,$(COV_PART)),$(filter top_%,$(TESTS)),$(TESTS)))
TEST_BUILD_RUN = $(if $(filter units,$(COV_PART)),$(filter-out $(DV_TOP_BUILD)/%,$(TEST_BUILDS)),\
  $(if $(filter top,$(COV_PART)),$(filter $(DV_TOP_BUILD)/%,$(TEST_BUILDS)),$(TEST_BUILDS)))

.PHONY: coverage coverage-report coverage-part
coverage-part:
	@case "$(COV_PART)" in (units|top) ;; (*) echo "coverage-part: COV_PART=units or top"; \
	  exit 1;; esac
	@mkdir -p $(COV_BUILD)/cov-data
	@$(MAKE) --no-print-directory BUILD=$(COV_BUILD) COVERAGE=1 TEST_BUILD_JOBS=$(JOBS) \
	  COV_PART=$(COV_PART) test

coverage:
	@rm -rf $(COV_BUILD)/cov-data $(COV_BUILD)/report $(COV_BUILD)/dv-top/*/*/coverage.dat
	@mkdir -p $(COV_BUILD)/cov-data
	@$(MAKE) --no-print-directory BUILD=$(COV_BUILD) COVERAGE=1 TEST_BUILD_JOBS=$(JOBS) test; rc=$$?; \
	  $(MAKE) --no-print-directory coverage-report; rc2=$$?; \
	  test $$rc -eq 0 || echo "coverage: make test failed under coverage (exit status $$rc)"; \
	  test $$rc -eq 0 && test $$rc2 -eq 0

# The data files are first merged by verilator_coverage ($(COV_BUILD)/report/merged.dat; a
# failed merge fails the report), then summed per unit and file by vtm_cov.py.
coverage-report:
	@files=$$(ls $(COV_BUILD)/cov-data/*.dat $(COV_BUILD)/dv-top/*/*/coverage.dat 2>/dev/null); \
	  test -n "$$files" || { echo "coverage: no data files under $(COV_BUILD)"; exit 1; }; \
	  mkdir -p $(COV_BUILD)/report; \
	  echo "coverage: merging $$(echo $$files | wc -w) data files"; \
	  $(VERILATOR_COVERAGE) --write $(COV_BUILD)/report/merged.dat $$files \
	  || { echo "coverage: verilator_coverage failed"; exit 1; }
	@$(PYTHON) dv/scripts/vtm_cov.py --data $(COV_BUILD)/report/merged.dat \
	  --exclude $(COV_EXCL) --out $(COV_BUILD)/report --target $(COV_TARGET) --rtl . \
	  --compiled '$(COV_BUILD)/**/*__verFiles.dat'

# The report's own checks (vtm_cov.py --selftest, a made-up two-unit tree): a pass, a unit below
# the target, a unit without data, an exclusion that names no point, an exclusion of a point
# that counted and an unparsed data line, each with the exit status it must give. In the suite.
.PHONY: run-coverage_selftest
run-coverage_selftest:
	@rm -rf $(BUILD)/cov-selftest
	@$(PYTHON) dv/scripts/vtm_cov.py --selftest $(BUILD)/cov-selftest >$(BUILD)/cov-selftest.log \
	  2>&1; rc=$$?; grep "selftest" $(BUILD)/cov-selftest.log; \
	  if [ $$rc -eq 0 ]; then echo "TEST PASSED"; else echo "TEST FAILED"; exit 1; fi
TESTS += coverage_selftest
