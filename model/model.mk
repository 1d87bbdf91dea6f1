# ============================================================================
# model.mk : reference model build, checks and statistics runs
# ============================================================================

MODEL_BIN   := model/bng_model
MODEL_STATS := $(BUILD)/model

MODEL_TESTS := test-model-tables test-dpi test-chain test-noiseless test-scl test-peer test-far-model \
               test-bler-short
TESTS       += $(MODEL_TESTS)

.PHONY: model $(MODEL_TESTS) bler far stats-core latency-table

# Variables set on this command line must not reach the model's make
model:
	@$(MAKE) --no-print-directory -C model MAKEOVERRIDES=

# ----------------------------------------------------------------------------
# Checks in make test
# ----------------------------------------------------------------------------

test-model-tables: model
	@$(PYTHON) dv/py/check_tables.py --model model/bng_tables.c
	$(call check_generated,model/bng_tables.c,$(PYTHON) model/gen_tables.py)

# The rpath lets the testbench find the shared object without LD_LIBRARY_PATH
test-dpi: model
	@rm -rf model/build/smoke
	@verilator --binary -Wall --quiet -Mdir model/build/smoke --top-module bng_dpi_smoke \
	  dv/common/bng_dpi_pkg.sv model/test/bng_dpi_smoke.sv \
	  -LDFLAGS "-L$(CURDIR)/model/build -lbng_model -Wl,-rpath,$(CURDIR)/model/build" -o bng_dpi_smoke 2>&1
	@model/build/smoke/bng_dpi_smoke 2>&1

test-chain: model
	@$(PYTHON) dv/py/check_chain.py --model $(MODEL_BIN) 2>&1

test-noiseless: model
	@$(PYTHON) dv/py/check_chain.py --model $(MODEL_BIN) --noiseless 2>&1

test-scl: model
	@$(PYTHON) dv/py/check_scl.py --lib model/build/libbng_model.so --frames 8 2>&1

test-peer: model
	@$(PYTHON) dv/py/peer_decode.py --model $(MODEL_BIN) 2>&1

test-far-model: model
	@$(PYTHON) model/stats.py far --model $(MODEL_BIN) --frames 20000 2>&1

test-bler-short: model
	@$(PYTHON) model/stats.py bler-short --model $(MODEL_BIN) 2>&1

# ----------------------------------------------------------------------------
# Full statistics, outside make test
# ----------------------------------------------------------------------------

# The RTL column decodes the first RTL_FRAMES frames of each point (and
# RTL_FAR_FRAMES of each false-alarm case) on the core testbench of the ue
# build. A value of 0 leaves the column out.
BLER_FRAMES    := 20000
FAR_FRAMES     := 200000
RTL_FRAMES     ?= $(BLER_FRAMES)
RTL_FAR_FRAMES ?= $(FAR_FRAMES)
STATS_JOBS     ?= $(shell nproc)

# The RTL column runs a core testbench built without coverage in a folder of
# its own, because its runs need no coverage data and run faster without it
STATS_BUILD := $(BUILD)/stats
STATS_CORE   = $(patsubst $(BUILD)/%,$(STATS_BUILD)/%,$(CORE_BIN))

stats_rtl = $(if $(filter 0,$(1)),,--core $(STATS_CORE) --core-seed $(CORE_SEED) --rtl-frames $(1) \
            --work $(MODEL_STATS)/vectors)

# The core testbench is a prerequisite only when the column runs, and its
# name is known only once dv/core/core.mk has been read
stats-core:
	@[ "$(STATS_RTL_FRAMES)" = 0 ] || [ "$(VARIANT)" = ue ] || \
	  { echo "the RTL column runs on the ue build, set VARIANT=ue or RTL_FRAMES=0" >&2; exit 1; }
	@[ "$(STATS_RTL_FRAMES)" = 0 ] || $(MAKE) --no-print-directory $(STATS_CORE) BUILD=$(STATS_BUILD) COVERAGE=0

bler: model
	@$(MAKE) --no-print-directory stats-core STATS_RTL_FRAMES=$(RTL_FRAMES)
	@mkdir -p $(MODEL_STATS)
	@$(PYTHON) model/stats.py bler --model $(MODEL_BIN) --frames $(BLER_FRAMES) \
	  --jobs $(STATS_JOBS) $(call stats_rtl,$(RTL_FRAMES)) 2>&1 | tee $(MODEL_STATS)/bler.log

far: model
	@$(MAKE) --no-print-directory stats-core STATS_RTL_FRAMES=$(RTL_FAR_FRAMES)
	@mkdir -p $(MODEL_STATS)
	@$(PYTHON) model/stats.py far --model $(MODEL_BIN) --frames $(FAR_FRAMES) \
	  --jobs $(STATS_JOBS) $(call stats_rtl,$(RTL_FAR_FRAMES)) 2>&1 | tee $(MODEL_STATS)/far.log

latency-table: model
	@$(MODEL_BIN) latency > doc/latency.rst
	@echo "latency-table: doc/latency.rst written"

# Frame errors of the fixed and double models at each trial scale, 3,000
# frames of seed 5 per case near its 1% point
SCALE_TRIALS := 2 3 4 5 6 7 8 12 16
SCALE_CASES  := 40,2048,-12 140,512,-1.5 100,1024,-6

.PHONY: scale-table

scale-table: model
	@echo "scale-table: A E Es/N0 scale fixed_errors double_errors, 3000 frames, seed 5"
	@for case in $(SCALE_CASES); do \
	  IFS=, read -r a e snr <<< "$$case"; \
	  for scale in $(SCALE_TRIALS); do \
	    $(MODEL_BIN) bler --payload $$a --e $$e --snr $$snr --frames 3000 --seed 5 --scale $$scale | \
	      awk -v a=$$a -v e=$$e -v scale=$$scale '!/^#/ { print "scale-table:", a, e, $$1, scale, $$3, $$4; n++ } \
	        END { exit n != 1 }' || { echo "scale-table: no result for A=$$a E=$$e scale $$scale" >&2; exit 1; }; \
	  done; \
	done
