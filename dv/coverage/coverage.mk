# ============================================================================
# coverage.mk : coverage instrumentation and the coverage report
# ============================================================================

# Included by the top Makefile after every testbench makefile, because it
# extends their build variables.

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

COV_BUILD    := $(BUILD)/coverage
COV_DATA     := $(abspath $(COV_BUILD))/data
COV_MIN      ?= 90
COV_FLAGS    := --coverage-line --coverage-user
COV_CHECKERS := $(addprefix dv/coverage/bng_cover_,top.sv leaf.sv crc.sv combine.sv rntirec.sv bind.sv)
COV_EXCLUDE  := dv/coverage/exclusions.tsv
COV_REPORT   := dv/coverage/report.py
COV_MERGED   := $(COV_BUILD)/merged.dat
COV_PLAN     := doc/testplan.rst

# Every test of make test that simulates RTL. The table and model checks
# simulate none.
COV_TESTS     = $(filter-out test-tables $(MODEL_TESTS),$(TESTS))

# Runs of each test, one data file a run. A test not named here is one run.
COV_RUNS_test-core      = $(CORE_TESTS)
COV_RUNS_test-ratrec    = $(RATREC_TESTS)
COV_RUNS_test-list-sort = $(LIST_BENCHES)
COV_RUNS_test-top       = $(TOP_RUNS)
cov_runs                = $(words $(or $(COV_RUNS_$(1)),$(1)))

# ----------------------------------------------------------------------------
# Instrumentation
# ----------------------------------------------------------------------------

# Every testbench model is built with coverage (the top Makefile says why).
# COVERAGE=0 builds plain models for runs that need no data, and must be
# given a BUILD of its own, because the models' names do not change.
COVERAGE ?= 1

ifeq ($(COVERAGE),1)

DV_VERILATOR        += $(COV_FLAGS) $(COV_CHECKERS)
TOP_VERILATOR_FLAGS += $(COV_FLAGS)
TOP_TB_SOURCES      += $(COV_CHECKERS)

$(CORE_BIN) $(CRC_BIN) $(LAG_BIN) $(CLAMP_BIN) $(LIST_SORT_BIN) $(LIST_BIN) $(RATREC_BIN) $(SCHED_BIN) $(TOP_SIM): \
  $(COV_CHECKERS)

# Every run writes its own data file, named after its build and target
override SIM_ARGS += +verilator+coverage+file+$$(mkdir -p $(COV_DATA) && \
  mktemp --suffix=.dat $(COV_DATA)/$(VARIANT)-$@.XXXXXX)

endif

.PHONY: coverage coverage-start

# Called by make test before its runs: clears the build's data and lists
# the runs each test must leave data for
coverage-start:
	@mkdir -p $(COV_DATA)
	@rm -f $(COV_DATA)/$(VARIANT)-*.dat $(COV_DATA)/$(VARIANT).runs
	@$(if $(filter 1,$(COVERAGE)),$(foreach test,$(COV_TESTS), \
	  echo "$(test) $(call cov_runs,$(test))" >> $(COV_DATA)/$(VARIANT).runs;) true)

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

# Merges the data of the last make test of each build. A build that was not
# tested, a test that failed, or a run that left no data fails the report.
coverage:
	@command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage not found" >&2; exit 1; }
	@mkdir -p $(COV_BUILD)
	@status=0; \
	for build in $(BUILDS); do \
	  runs=$(COV_DATA)/$$build.runs; results=$(BUILD)/test/status-$$build; \
	  if [ ! -s $$runs ] || [ ! -e $$results/done ]; then \
	    echo "coverage: no finished make test VARIANT=$$build with coverage in $(BUILD)"; status=1; continue; \
	  fi; \
	  while read -r test expected; do \
	    read -r verdict seed 2>/dev/null < $$results/$$test || verdict=none; \
	    found=$$(find $(COV_DATA) -maxdepth 1 -name "$$build-$$test.*.dat" | wc -l); \
	    echo "coverage: $$build $$test, $$verdict on seed $${seed:-none}, $$found of $$expected runs with data"; \
	    [ "$$verdict" = pass ] || { echo "coverage: $$build $$test did not pass in make test"; status=1; }; \
	    [ "$$found" -eq "$$expected" ] || { echo "coverage: $$build $$test left $$found data files for $$expected runs"; status=1; }; \
	  done < $$runs; \
	done; \
	[ $$status -eq 0 ] || { echo "coverage: FAIL, data incomplete"; exit 1; }
	@verilator_coverage --write $(COV_MERGED) $(COV_DATA)/*.dat
	@rm -rf $(COV_BUILD)/annotated
	@verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null
	@echo "coverage: uncovered lines and branches are marked in $(COV_BUILD)/annotated"
	@$(PYTHON) $(COV_REPORT) --data $(COV_MERGED) --exclusions $(COV_EXCLUDE) --min $(COV_MIN) \
	  --checkers "$(COV_CHECKERS)" --plan $(COV_PLAN) \
	  --file-lists "$(foreach build,$(BUILDS),rtl/bng_$(build).f)" | tee $(COV_BUILD)/report.txt
