# ============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# ============================================================================

# Included by the top Makefile after every testbench makefile, because it
# extends their build variables in coverage builds.

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

COV_BUILD    := $(BUILD)/coverage
COV_DATA     ?= $(abspath $(COV_BUILD))/data
COV_MIN      ?= 90
COV_JOBS     ?= 2
COV_FLAGS    := --coverage-line --coverage-user
COV_CHECKERS := $(addprefix dv/coverage/bng_cover_,top.sv leaf.sv crc.sv combine.sv rntirec.sv bind.sv)
COV_EXCLUDE  := dv/coverage/exclusions.tsv
COV_REPORT   := dv/coverage/report.py
COV_MERGED   := $(COV_BUILD)/merged.dat

# Every test of make test that simulates RTL, in each build. The table and
# model checks simulate none.
COV_TESTS     = $(filter-out test-tables $(MODEL_TESTS),$(TESTS))

.PHONY: coverage coverage-tests coverage-report

# ----------------------------------------------------------------------------
# Instrumented builds and runs
# ----------------------------------------------------------------------------

# Set by the coverage target on its own sub-make, with BUILD moved to
# COV_BUILD, so these models never replace the ones make test runs
ifeq ($(COVERAGE),1)

DV_VERILATOR        += $(COV_FLAGS) $(COV_CHECKERS)
TOP_VERILATOR_FLAGS += $(COV_FLAGS)
TOP_TB_SOURCES      += $(COV_CHECKERS)

$(CORE_BIN) $(CRC_BIN) $(LAG_BIN) $(LIST_SORT_BIN) $(LIST_BIN) $(RATREC_BIN) $(SCHED_BIN) $(TOP_SIM): \
  $(COV_CHECKERS) dv/coverage/coverage.mk

# Every run writes its own data file, named after its build and target
SIM_ARGS = +verilator+coverage+file+$$(mktemp --suffix=.dat $(COV_DATA)/$(VARIANT)-$@-XXXXXX)

endif

# Every test runs even when another fails, as in make test
coverage-tests:
	@pass=0; fail=0; failed=""; \
	for test in $(COV_TESTS); do \
	  if $(MAKE) --no-print-directory $$test; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$test"; \
	  fi; \
	done; \
	echo "coverage: $(VARIANT) tests $$pass passed, $$fail failed$${failed:+:}$$failed"; \
	[ $$fail -eq 0 ]

# ----------------------------------------------------------------------------
# Coverage run and report
# ----------------------------------------------------------------------------

COV_SUBMAKE = $(MAKE) --no-print-directory coverage-tests COVERAGE=1 BUILD=$(COV_BUILD) \
  COV_DATA=$(COV_DATA) DV_JOBS=$(COV_JOBS) TOP_BUILD_JOBS=$(COV_JOBS) SEED=$(SEED)

# Both builds run and the report is written even when a test fails
coverage:
	@command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage not found" >&2; exit 1; }
	@rm -rf $(COV_DATA) && mkdir -p $(COV_DATA)
	@status=0; \
	$(COV_SUBMAKE) VARIANT=ue || status=1; \
	$(COV_SUBMAKE) VARIANT=scan || status=1; \
	$(MAKE) --no-print-directory coverage-report VARIANT=ue || status=1; \
	[ $$status -eq 0 ] || echo "coverage: FAILED, see $(COV_BUILD)/report.txt and the test logs"; \
	exit $$status

# Merges the data files of the last run and reports them again. Every test
# target of both builds must have left data.
coverage-report:
	@for run in $(addprefix ue-,$(COV_TESTS)) scan-test-top; do \
	  ls $(COV_DATA)/$$run-*.dat >/dev/null 2>&1 || { echo "coverage: no $$run data in $(COV_DATA)" >&2; exit 1; }; \
	done
	@verilator_coverage --write $(COV_MERGED) $(COV_DATA)/*.dat
	@verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_MERGED)
	@rm -rf $(COV_BUILD)/annotated
	@verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null
	@$(PYTHON) $(COV_REPORT) --data $(COV_MERGED) --exclusions $(COV_EXCLUDE) --min $(COV_MIN) \
	  --checkers "$(COV_CHECKERS)" --uncovered $(COV_BUILD)/uncovered.txt | tee $(COV_BUILD)/report.txt
