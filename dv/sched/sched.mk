# ============================================================================
# sched.mk : tb_sched_scan build and test
# ============================================================================

SCHED_DIR := $(DV_DIR)/tb_sched_scan
SCHED_BIN := $(SCHED_DIR)/Vtb_sched_scan

.PHONY: test-sched-scan

$(SCHED_BIN): dv/sched/tb_sched_scan.sv $(DV_RTL_DEPS) dv/sched/sched.mk
	$(call dv_build,tb_sched_scan,$(DV_COMMON) $<)

test-sched-scan: $(SCHED_BIN)
	@$(call dv_run,tb_sched_scan,$(SCHED_BIN) $(DV_RUN),$(SCHED_DIR)/test.log)
