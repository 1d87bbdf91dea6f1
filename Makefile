# ============================================================================
# Makefile : lint, elaboration, tests and generated tables
# ============================================================================

VARIANT  ?= ue
SEED     ?= 7
BUILD    ?= build
PYTHON   ?= python3
SIM_ARGS ?=

SHELL       := /bin/bash
.SHELLFLAGS := -euo pipefail -c

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# Builds with RTL, each listed in rtl/bng_<build>.f
BUILDS    := ue scan
FILE_LIST := rtl/bng_$(VARIANT).f
SOURCES    = $(filter %.sv,$(shell sed 's://.*::' $(FILE_LIST) 2>/dev/null))

# Until bng_top exists, every module in the file list is checked as a top
MODULES = $(shell sed -n 's/^module \([a-z0-9_]*\).*/\1/p' $(SOURCES))
TOP    ?= $(if $(wildcard rtl/bng_top.sv),bng_top,$(MODULES))

CRC_GEN := rtl/gen/gen_crc_tables.py
CRC_PKG := rtl/bng_crc_tables_pkg.sv

# Test sub-targets run by make test, each logging under $(BUILD)/test. Each
# one's output, result and seed is kept in TEST_STATUS, which the mutant
# runs of CI read in place of running the unmutated tree again. TEST_JOBS
# above 1 runs sub-targets side by side, the longest first, and is safe
# only once every model they need is built.
TESTS       := test-tables
TEST_STATUS  = $(BUILD)/test/status-$(VARIANT)
TEST_JOBS   ?= 1
TEST_LONG   := test-top test-list-sort test-chain test-core test-noiseless test-peer test-dpi

# Compiler cache of the Verilator builds, used when OBJCACHE=ccache. Paths
# inside the tree are hashed relative to it, so a copy of the tree hits the
# entries of the original, and the precompiled header of the Verilator
# builds is allowed. Verilator then writes one object per C++ file instead
# of a few large groups, so a one-line change recompiles only the files it
# touches.
OBJCACHE ?=
ifneq ($(OBJCACHE),)
export OBJCACHE
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros
VERILATOR_GROUPS         := --output-groups 0
endif

include model/model.mk

.PHONY: lint lint-build elab elab-build test $(TESTS) tables model clean variant-check

variant-check:
	@[ -f $(FILE_LIST) ] || { echo "$(FILE_LIST) not found: the $(VARIANT) build has no RTL yet" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint:
	@for build in $(BUILDS); do $(MAKE) --no-print-directory lint-build VARIANT=$$build; done

lint-build: variant-check
	@for top in $(TOP); do \
	  echo "lint: $(VARIANT) verilator -Wall, top $$top"; \
	  verilator --lint-only -Wall --quiet --top-module $$top rtl/lint.vlt -f $(FILE_LIST); \
	done
	@echo "lint: $(VARIANT) slang -Wextra, top $(TOP)"
	@slang -q -Wextra -Werror $(addprefix --top ,$(TOP)) -f $(FILE_LIST)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

elab:
	@for build in $(BUILDS); do $(MAKE) --no-print-directory elab-build VARIANT=$$build; done

elab-build: variant-check
	@mkdir -p $(BUILD)/elab
	@for top in $(TOP); do \
	  echo "elab: $(VARIANT) yosys, top $$top"; \
	  TOP=$$top FILE_LIST=$(FILE_LIST) yosys -q -l $(BUILD)/elab/$(VARIANT)-$$top.log -c syn/elab.tcl; \
	done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

# Each sub-target's output is printed whole when it ends, under a lock so
# that parallel ones do not interleave
TEST_ORDER = $(foreach test,$(TEST_LONG),$(filter $(test),$(TESTS))) $(filter-out $(TEST_LONG),$(TESTS))
TEST_ONE   = log=$(TEST_STATUS)/$$1.log; \
             if $(MAKE) --no-print-directory $$1 > $$log 2>&1; then verdict=pass; \
             else verdict=fail; echo "test: $$1 FAILED" >> $$log; fi; \
             echo "$$verdict $(SEED)" > $(TEST_STATUS)/$$1; \
             flock $(TEST_STATUS)/lock cat $$log

test: variant-check
	@rm -rf $(TEST_STATUS) && mkdir -p $(TEST_STATUS)
	@$(MAKE) --no-print-directory coverage-start
	@printf '%s\n' $(TEST_ORDER) | xargs -P $(TEST_JOBS) -n 1 bash -c '$(TEST_ONE)' test
	@pass=0; fail=0; failed=""; \
	for test in $(TESTS); do \
	  read -r verdict seed 2>/dev/null < $(TEST_STATUS)/$$test || verdict=none; \
	  if [ $$verdict = pass ]; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); failed="$$failed $$test"; \
	  fi; \
	done; \
	echo "test: $$pass passed, $$fail failed$${failed:+:}$$failed"; \
	touch $(TEST_STATUS)/done; \
	[ $$fail -eq 0 ]

test-tables:
	@mkdir -p $(BUILD)/test
	@$(PYTHON) dv/py/check_tables.py 2>&1 | tee $(BUILD)/test/tables.log
	@$(PYTHON) $(CRC_GEN) -o $(BUILD)/test/bng_crc_tables_pkg.sv
	@diff -u $(CRC_PKG) $(BUILD)/test/bng_crc_tables_pkg.sv 2>&1 | tee -a $(BUILD)/test/tables.log || \
	  { echo "$(CRC_PKG) is out of date, run make tables" | tee -a $(BUILD)/test/tables.log; exit 1; }
	@echo "$(CRC_PKG) matches $(CRC_GEN)" | tee -a $(BUILD)/test/tables.log

# ----------------------------------------------------------------------------
# Generated tables and reference model
# ----------------------------------------------------------------------------

tables:
	$(PYTHON) $(CRC_GEN) -o $(CRC_PKG)

model:
	@[ -f model/Makefile ] || { echo "model: model/Makefile not found, the reference model is not in this tree yet" >&2; exit 1; }
	$(MAKE) -C model

clean:
	rm -rf -- $(BUILD)

# ----------------------------------------------------------------------------
# Unit and core testbenches
# ----------------------------------------------------------------------------

include dv/core/core.mk
include dv/crc/crc.mk
include dv/list_sort/list_sort.mk
include dv/ratrec/ratrec.mk
include dv/sched/sched.mk
include dv/top/top.mk
include dv/mutants/mutants.mk
include syn/synth.mk
include dv/gls/gls.mk
include dv/formal/formal.mk

# Coverage is built into every testbench model of make test, and its runs
# write the data that make coverage merges, so no model is built twice. The
# mutant copies build the same instrumented models. Each copy then takes
# every C++ file its line leaves unchanged from ccache and spends most of
# its time in Verilator and in the few files it recompiles, while its test
# stops at the first failure. Plain copies would run their tests about 1.7
# times faster (tb_core), but would need a second, plain build of every
# model in CI to hit the cache, which costs far more than the mutants' runs
# lose.
include dv/coverage/coverage.mk

TESTS += test-core test-crc-lag test-crc-scan test-list-sort test-ratrec test-ratrec-cycles test-sched-scan test-top

# The unit and core testbench models of make test, built ahead of it in CI
.PHONY: bench-build
bench-build: $(CORE_BIN) $(CRC_BIN) $(LAG_BIN) $(CLAMP_BIN) $(LIST_SORT_BIN) $(LIST_BIN) $(RATREC_BIN) $(SCHED_BIN)

# The scan build's top-level tests. The model and unit tests, test-crc-scan
# and test-sched-scan included, do not depend on VARIANT and run with the ue
# build, so the two builds can be tested side by side.
ifeq ($(VARIANT),scan)
TESTS := test-top
endif

