# ============================================================================
# core.mk : shared bench rules, tb_core build, tests and runs
# ============================================================================

# ----------------------------------------------------------------------------
# Shared bench build and run
# ----------------------------------------------------------------------------

DV_DIR        := $(BUILD)/dv_core
MODEL_LIB     := model/build/libbng_model.so
DV_RTL_LIST   := rtl/bng_ue.f
DV_RTL        := $(filter %.sv,$(shell sed 's://.*::' $(DV_RTL_LIST) 2>/dev/null))

# Modules missing from the file list are found through +incdir+rtl, so every
# RTL file is a prerequisite
DV_RTL_DEPS   := $(DV_RTL_LIST) $(wildcard rtl/*.sv rtl/*.svh dv/formal/*.sv dv/formal/*.svh dv/formal/*.f) \
                 dv/common/dv.vlt

# The package goes first when the file list does not name it
DV_PKG        := $(if $(filter rtl/bng_pkg.sv,$(DV_RTL)),,rtl/bng_pkg.sv)
DV_COMMON     := dv/common/bng_tb_pkg.sv dv/common/bng_tb_clock.sv
DV_DPI        := dv/common/bng_dpi_pkg.sv $(DV_COMMON)
DV_RUN        := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

# Warnings are kept in the build log. Any warning in a dv/ file fails the
# build, while RTL warnings are left to make lint. The core flattens into a
# few very large C++ functions, and splitting them halves the build time.
DV_JOBS       ?= 0
DV_CHECKERS   := -f dv/formal/bng_fv.f -f dv/formal/bng_fv_core.f
DV_VERILATOR  := verilator --binary --timing --assert -Wall -Wno-fatal \
                 --x-assign unique --x-initial unique --timescale 1ps/1ps -j $(DV_JOBS) $(VERILATOR_GROUPS) \
                 --output-split 3000 --output-split-cfuncs 300 \
                 rtl/lint.vlt dv/common/dv.vlt $(DV_PKG) -f $(DV_RTL_LIST) $(DV_CHECKERS)

# The model library is loaded at run time, so a newer one needs no relink
DV_LINK       := $(abspath $(MODEL_LIB)) -LDFLAGS -Wl,-rpath,$(abspath $(dir $(MODEL_LIB)))

# $(call dv_build,<top module>,<sources and options>,<file list>) builds the
# target. The file list replaces DV_RTL_LIST when given.
define dv_build
@mkdir -p $(@D)
@echo "$(1): building in $(@D)"
@$(if $(3),$(subst -f $(DV_RTL_LIST),-f $(3),$(DV_VERILATOR)),$(DV_VERILATOR)) $(2) --top-module $(1) \
  --Mdir $(@D) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
@! grep -E '^%Warning.*dv/' $(@D)/build.log || { rm -f $@; exit 1; }
endef

# $(call dv_run,<bench>,<command>,<log>) passes when the command exits cleanly
# and logs the bench's PASS line
dv_run = if $(2) $(SIM_ARGS) > $(3) 2>&1 && grep -q "^$(1): PASS" $(3); then grep "^$(1):" $(3) | tail -n 4; \
         else echo "$(1): FAILED, see $(3)"; grep -m 5 -E 'FAIL|Assertion|%Error' $(3) || tail -n 5 $(3); false; fi

# ----------------------------------------------------------------------------
# tb_core
# ----------------------------------------------------------------------------

CORE_DIR      := $(DV_DIR)/tb_core
CORE_BIN      := $(CORE_DIR)/Vtb_core
CORE_TB       := $(DV_DPI) dv/core/bng_core_tb_pkg.sv dv/core/tb_core.sv dv/core/bng_walk_check.sv

# Tests run by make test-core, each on CORE_SEED, CORE_JOBS at a time.
# CORE_STOP_ON_FAIL starts no test after the first failure, as the mutant
# runs do.
CORE_TESTS        := random corners noiseless early leaves dr4 lag b2b reset count
CORE_SEED         ?= $(SEED)
CORE_RUN          := +verilator+rand+reset+2 +verilator+seed+$(CORE_SEED) +seed=$(CORE_SEED)
CORE_JOBS         ?= $(shell nproc)
CORE_STOP_ON_FAIL ?=

.PHONY: test-core core-cycles

$(CORE_BIN): $(CORE_TB) $(DV_RTL_DEPS) dv/core/core.mk | model
	$(call dv_build,tb_core,$(CORE_TB) $(DV_LINK))

# Each test leaves PASS, FAIL or SKIPPED in CORE_DIR/runs/<test>, and the
# results are printed in list order. A test with no result counts as failed.
CORE_ONE = if [ -n "$(CORE_STOP_ON_FAIL)" ] && [ -e $(CORE_DIR)/runs/stop ]; then \
             echo SKIPPED > $(CORE_DIR)/runs/$$1; exit 0; fi; \
           log=$(CORE_DIR)/$$1.log; \
           if $(CORE_BIN) +test=$$1 $(CORE_RUN) $(SIM_ARGS) > $$log 2>&1 && grep -q "^tb_core: PASS" $$log; then \
             echo PASS > $(CORE_DIR)/runs/$$1; \
           else echo FAIL > $(CORE_DIR)/runs/$$1; touch $(CORE_DIR)/runs/stop; fi

test-core: $(CORE_BIN)
	@rm -rf $(CORE_DIR)/runs && mkdir -p $(CORE_DIR)/runs
	@printf '%s\n' $(CORE_TESTS) | xargs -P $(CORE_JOBS) -n 1 bash -c '$(CORE_ONE)' test
	@failed=0; \
	for test in $(CORE_TESTS); do \
	  log=$(CORE_DIR)/$$test.log; \
	  case $$(cat $(CORE_DIR)/runs/$$test 2>/dev/null || echo none) in \
	    PASS) grep '^tb_core: PASS' $$log ;; \
	    SKIPPED) echo "tb_core: $$test not run, stopped at the first failure" ;; \
	    FAIL) failed=$$((failed + 1)); echo "tb_core: $$test FAILED, see $$log"; \
	          grep -m 4 'FAIL' $$log || tail -n 5 $$log ;; \
	    *) failed=$$((failed + 1)); echo "tb_core: $$test FAILED, no result" ;; \
	  esac; \
	done; \
	[ $$failed -eq 0 ]

core-cycles: $(CORE_BIN)
	@$(CORE_BIN) +test=cycles $(CORE_RUN) $(SIM_ARGS) > $(CORE_DIR)/cycles.log 2>&1 || { tail -n 5 $(CORE_DIR)/cycles.log; exit 1; }
	@grep -q '^tb_core: PASS' $(CORE_DIR)/cycles.log
	@sed -n 's/^core-cycles: //p' $(CORE_DIR)/cycles.log

# ----------------------------------------------------------------------------
# RTL runs of model jobs and vector files
# ----------------------------------------------------------------------------

# $(call core_run,<plusargs>,<log>,<prefix>) runs tb_core and prints its
# result lines, which start with the prefix
core_run = $(CORE_BIN) $(1) $(CORE_RUN) $(SIM_ARGS) > $(2) 2>&1 || { tail -n 5 $(2); exit 1; }; \
           grep -q '^tb_core: PASS' $(2); grep '^$(3):' $(2)

# Frame f is the model job of seed SWEEP_FIRST_SEED + f. SWEEP_RNTIS=four
# loads four distinct valid RNTIs, as the false-alarm run needs, and
# SWEEP_RNTI fixes the transmitted RNTI (a negative value draws one per frame).
SWEEP_A          ?= 40
SWEEP_E          ?= 1024
SWEEP_SNR        ?= 0.0
SWEEP_FRAMES     ?= 100
SWEEP_FIRST_SEED ?= 1
SWEEP_FLAGS      ?= 0
SWEEP_RNTIS      ?= one
SWEEP_RNTI       ?= -1
SWEEP_LOG        ?= $(CORE_DIR)/sweep-$(SWEEP_A)-$(SWEEP_E)-$(SWEEP_SNR)-$(SWEEP_FLAGS).log

# Frames of a vector file from the model's encode command, decoded against
# the file's transmitted RNTI alone or against VECTOR_TABLE (up to four
# 4-digit hex RNTIs joined by commas). VECTOR_FRAMES limits the count.
VECTORS       ?=
VECTOR_FRAMES ?= -1
VECTOR_TABLE  ?=
VECTOR_LOG    ?= $(CORE_DIR)/vectors-$(notdir $(VECTORS)).log

.PHONY: core-sweep core-vectors

core-sweep: $(CORE_BIN)
	@$(call core_run,+test=sweep +a=$(SWEEP_A) +e=$(SWEEP_E) +snr=$(SWEEP_SNR) +frames=$(SWEEP_FRAMES) \
	  +first_seed=$(SWEEP_FIRST_SEED) +flags=$(SWEEP_FLAGS) +rntis=$(SWEEP_RNTIS) +rnti=$(SWEEP_RNTI),$(SWEEP_LOG),sweep)

core-vectors: $(CORE_BIN)
	@[ -n "$(VECTORS)" ] && [ -f "$(VECTORS)" ] || { echo "core-vectors: VECTORS=<file> not found" >&2; exit 1; }
	@$(call core_run,+test=vectors +vectors=$(VECTORS) $(if $(VECTOR_TABLE),+rnti_table=$(VECTOR_TABLE)) \
	  $(if $(filter -1,$(VECTOR_FRAMES)),,+frames=$(VECTOR_FRAMES)),$(VECTOR_LOG),vectors)
