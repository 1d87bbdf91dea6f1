# ============================================================================
# ratrec.mk : tb_ratrec build and test
# ============================================================================

# Shares DV_DIR, DV_COMMON, DV_PKG, DV_RTL, DV_VERILATOR and MODEL_LIB with
# dv/core/core.mk, which the top Makefile includes first.

RATREC_DIR   := $(DV_DIR)/tb_ratrec
RATREC_BIN   := $(RATREC_DIR)/Vtb_ratrec
RATREC_TB    := dv/common/bng_dpi_pkg.sv $(DV_COMMON) dv/ratrec/tb_ratrec.sv

RATREC_TESTS := ingress corners random reset
RATREC_RUN   := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

.PHONY: test-ratrec test-ratrec-cycles

$(RATREC_BIN): $(RATREC_TB) $(DV_RTL) $(DV_PKG) dv/ratrec/ratrec.mk | $(MODEL_LIB)
	@mkdir -p $(RATREC_DIR)
	@echo "tb_ratrec: building in $(RATREC_DIR)"
	@$(DV_VERILATOR) $(RATREC_TB) --top-module tb_ratrec --Mdir $(RATREC_DIR) \
	  $(abspath $(MODEL_LIB)) -LDFLAGS -Wl,-rpath,$(abspath $(dir $(MODEL_LIB))) \
	  > $(RATREC_DIR)/build.log 2>&1 || { tail -n 40 $(RATREC_DIR)/build.log; exit 1; }
	@! grep -E '^%Warning.*dv/' $(RATREC_DIR)/build.log

test-ratrec: $(RATREC_BIN)
	@failed=0; \
	for test in $(RATREC_TESTS); do \
	  log=$(RATREC_DIR)/$$test.log; \
	  if $(RATREC_BIN) +test=$$test $(RATREC_RUN) $(SIM_ARGS) > $$log 2>&1 && grep -q '^tb_ratrec: PASS' $$log; then \
	    grep '^tb_ratrec: PASS' $$log; \
	  else \
	    failed=$$((failed + 1)); echo "tb_ratrec: $$test FAILED, see $$log"; grep -m 3 'FAIL' $$log || tail -n 5 $$log; \
	  fi; \
	done; \
	[ $$failed -eq 0 ]

# Interval and latency of every job against E/8 + 16
test-ratrec-cycles: $(RATREC_BIN)
	@log=$(RATREC_DIR)/cycles.log; \
	$(RATREC_BIN) +test=cycles $(RATREC_RUN) $(SIM_ARGS) > $$log 2>&1 || true; \
	grep -h '^tb_ratrec: cycles' $$log || true; \
	grep -q '^tb_ratrec: PASS' $$log || { grep -m 3 'FAIL' $$log || tail -n 5 $$log; exit 1; }
