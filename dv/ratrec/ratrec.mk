# ============================================================================
# ratrec.mk : tb_ratrec build and tests
# ============================================================================

RATREC_DIR   := $(DV_DIR)/tb_ratrec
RATREC_BIN   := $(RATREC_DIR)/Vtb_ratrec
RATREC_TB    := $(DV_DPI) dv/ratrec/tb_ratrec.sv
RATREC_TESTS := ingress corners random reset

.PHONY: test-ratrec test-ratrec-cycles

$(RATREC_BIN): $(RATREC_TB) $(DV_RTL_DEPS) dv/ratrec/ratrec.mk | model
	$(call dv_build,tb_ratrec,$(RATREC_TB) $(DV_LINK))

test-ratrec: $(RATREC_BIN)
	@failed=0; \
	for test in $(RATREC_TESTS); do \
	  $(call dv_run,tb_ratrec,$(RATREC_BIN) +test=$$test $(DV_RUN),$(RATREC_DIR)/$$test.log) || failed=1; \
	done; \
	[ $$failed -eq 0 ]

# Interval and latency of every job against E/8 + 16. A non-zero exit
# fails the run even after its PASS line.
test-ratrec-cycles: $(RATREC_BIN)
	@log=$(RATREC_DIR)/cycles.log; status=0; \
	$(RATREC_BIN) +test=cycles $(DV_RUN) $(SIM_ARGS) > $$log 2>&1 || status=$$?; \
	grep -h '^tb_ratrec: cycles' $$log || true; \
	if [ $$status -ne 0 ] || ! grep -q '^tb_ratrec: PASS' $$log; then \
	  echo "tb_ratrec: cycles FAILED, exit status $$status, see $$log"; \
	  grep -m 3 -E 'FAIL|%Error' $$log || tail -n 5 $$log; exit 1; \
	fi
