# ============================================================================
# crc.mk : scan-build core against the model's residue RNTI
# ============================================================================

# ----------------------------------------------------------------------------
# Sources and build
# ----------------------------------------------------------------------------

# The core's own file list carries bng_rntirec, which the ue list leaves out
CRC_DIR       := $(BUILD)/dv_crc
CRC_BIN       := $(CRC_DIR)/Vtb_crc_scan
CRC_RTL_LIST  := rtl/bng_core.f
CRC_TB        := dv/common/bng_dpi_pkg.sv $(DV_COMMON) dv/crc/tb_crc_scan.sv
CRC_VERILATOR  = $(subst -f $(DV_RTL_LIST),-f $(CRC_RTL_LIST),$(DV_VERILATOR))

# Decodes and seed of make test-crc-scan
CRC_JOBS      ?= 150
CRC_SEED      ?= $(SEED)

.PHONY: test-crc-scan

$(CRC_BIN): $(CRC_TB) $(CRC_RTL_LIST) $(DV_RTL_DEPS) dv/common/dv.vlt dv/crc/crc.mk | $(MODEL_LIB)
	@mkdir -p $(CRC_DIR)
	@echo "tb_crc_scan: building in $(CRC_DIR)"
	@$(CRC_VERILATOR) $(CRC_TB) --top-module tb_crc_scan --Mdir $(CRC_DIR) \
	  $(abspath $(MODEL_LIB)) -LDFLAGS -Wl,-rpath,$(abspath $(dir $(MODEL_LIB))) \
	  > $(CRC_DIR)/build.log 2>&1 || { tail -n 40 $(CRC_DIR)/build.log; exit 1; }
	@! grep -E '^%Warning.*dv/' $(CRC_DIR)/build.log || { rm -f $@; exit 1; }

# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------

test-crc-scan: $(CRC_BIN)
	@log=$(CRC_DIR)/scan.log; \
	if $(CRC_BIN) +seed=$(CRC_SEED) +jobs=$(CRC_JOBS) +verilator+rand+reset+2 \
	     +verilator+seed+$(CRC_SEED) $(SIM_ARGS) > $$log 2>&1 && grep -q '^tb_crc_scan: PASS' $$log; then \
	  grep '^tb_crc_scan: PASS' $$log; \
	else \
	  echo "tb_crc_scan: FAILED, see $$log"; grep -m 3 'FAIL' $$log || tail -n 5 $$log; exit 1; \
	fi

# ----------------------------------------------------------------------------
# bng_crc alone under fast-leaf traffic
# ----------------------------------------------------------------------------

LAG_BIN       := $(CRC_DIR)/tb_crc_lag/Vtb_crc_lag
LAG_TB        := $(DV_COMMON) dv/crc/tb_crc_lag.sv
LAG_DECODES   ?= 400

.PHONY: test-crc-lag

$(LAG_BIN): $(LAG_TB) $(CRC_RTL_LIST) $(DV_RTL_DEPS) dv/common/dv.vlt dv/crc/crc.mk
	@mkdir -p $(dir $@)
	@echo "tb_crc_lag: building in $(dir $@)"
	@$(CRC_VERILATOR) $(LAG_TB) --top-module tb_crc_lag --Mdir $(dir $@) \
	  > $(dir $@)build.log 2>&1 || { tail -n 40 $(dir $@)build.log; exit 1; }
	@! grep -E '^%Warning.*dv/' $(dir $@)build.log || { rm -f $@; exit 1; }

test-crc-lag: $(LAG_BIN)
	@log=$(CRC_DIR)/lag.log; \
	if $(LAG_BIN) +seed=$(CRC_SEED) +decodes=$(LAG_DECODES) +verilator+rand+reset+2 \
	     +verilator+seed+$(CRC_SEED) $(SIM_ARGS) > $$log 2>&1 && grep -q '^tb_crc_lag: PASS' $$log; then \
	  grep '^tb_crc_lag: PASS' $$log; \
	else \
	  echo "tb_crc_lag: FAILED, see $$log"; grep -m 3 'FAIL' $$log || tail -n 5 $$log; exit 1; \
	fi

include dv/crc/clamp.mk
