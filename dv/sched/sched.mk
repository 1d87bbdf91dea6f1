# ============================================================================
# sched.mk : tb_sched_scan build and test
# ============================================================================

# Shares DV_DIR, DV_RTL_DEPS and DV_VERILATOR with dv/core/core.mk, which the top
# Makefile includes first.

SCHED_DIR := $(DV_DIR)/tb_sched_scan
SCHED_BIN := $(SCHED_DIR)/Vtb_sched_scan
SCHED_TB  := $(DV_COMMON) dv/sched/tb_sched_scan.sv

.PHONY: test-sched-scan

$(SCHED_BIN): $(SCHED_TB) $(DV_RTL_DEPS) dv/common/dv.vlt dv/sched/sched.mk
	@mkdir -p $(SCHED_DIR)
	@echo "tb_sched_scan: building in $(SCHED_DIR)"
	@$(DV_VERILATOR) $(SCHED_TB) --top-module tb_sched_scan --Mdir $(SCHED_DIR) \
	  > $(SCHED_DIR)/build.log 2>&1 || { tail -n 40 $(SCHED_DIR)/build.log; exit 1; }
	@! grep -E '^%Warning.*dv/' $(SCHED_DIR)/build.log || { rm -f $@; exit 1; }

test-sched-scan: $(SCHED_BIN)
	@log=$(SCHED_DIR)/test.log; \
	if $(SCHED_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(SIM_ARGS) > $$log 2>&1 && \
	   grep -q '^tb_sched_scan: PASS' $$log; then \
	  grep '^tb_sched_scan:' $$log; \
	else \
	  echo "tb_sched_scan: FAILED, see $$log"; grep -m 5 'FAIL\|Assertion\|%Error' $$log || tail -n 5 $$log; exit 1; \
	fi
