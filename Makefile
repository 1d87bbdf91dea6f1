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

BUILDS    := ue scan
FILE_LIST := rtl/bng_$(VARIANT).f
TOP       ?= bng_top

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

.PHONY: lint elab test $(TESTS) tables clean variant-check

variant-check:
	@[ -f $(FILE_LIST) ] || { echo "$(FILE_LIST) not found, VARIANT is ue or scan" >&2; exit 1; }

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint:
	@for build in $(BUILDS); do \
	  echo "lint: $$build verilator -Wall, top $(TOP)"; \
	  verilator --lint-only -Wall --quiet --top-module $(TOP) rtl/lint.vlt -f rtl/bng_$$build.f; \
	  echo "lint: $$build slang -Wextra, top $(TOP)"; \
	  slang -q -Wextra -Werror --top $(TOP) -f rtl/bng_$$build.f; \
	done
	@$(if $(filter bng_top,$(TOP)),$(MAKE) --no-print-directory lint-top)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	@for build in $(BUILDS); do \
	  echo "elab: $$build yosys, top $(TOP)"; \
	  TOP=$(TOP) FILE_LIST=rtl/bng_$$build.f yosys -q -l $(BUILD)/elab/$$build-$(TOP).log -c syn/elab.tcl; \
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

test: variant-check model
	@rm -rf $(TEST_STATUS) && mkdir -p $(TEST_STATUS)
	@$(MAKE) --no-print-directory coverage-start
	@printf '%s\n' $(TEST_ORDER) | xargs -P $(TEST_JOBS) -n 1 bash -c '$(TEST_ONE)' test
	@failed=""; \
	for test in $(TESTS); do \
	  read -r verdict seed 2>/dev/null < $(TEST_STATUS)/$$test && [ $$verdict = pass ] || failed="$$failed $$test"; \
	done; \
	fail=$$(wc -w <<< "$$failed"); \
	echo "test: $$(($(words $(TESTS)) - fail)) passed, $$fail failed$${failed:+:}$$failed"; \
	touch $(TEST_STATUS)/done; \
	[ $$fail -eq 0 ]

# $(call check_generated,<file>,<generator command>) regenerates the file
# under BUILD and fails when the committed one differs
define check_generated
@mkdir -p $(BUILD)/test
@$(2) $(BUILD)/test/$(notdir $(1))
@diff -u $(1) $(BUILD)/test/$(notdir $(1)) || { echo "$(1) is out of date, run make tables"; exit 1; }
@echo "$(1) matches its generator"
endef

test-tables:
	@$(PYTHON) dv/py/check_tables.py
	$(call check_generated,$(CRC_PKG),$(PYTHON) $(CRC_GEN) -o)

# ----------------------------------------------------------------------------
# Generated tables
# ----------------------------------------------------------------------------

tables:
	$(PYTHON) $(CRC_GEN) -o $(CRC_PKG)
	cd model && $(PYTHON) gen_tables.py bng_tables.c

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

# Every testbench model of make test is built with coverage, and the mutant
# copies build the same models, so they take every C++ file their line leaves
# unchanged from ccache. A plain build of every model would cost CI far more
# than the 1.7 times slower runs of the instrumented ones.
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

