# ============================================================================
# crc.mk : bng_crc benches, scan-build core and margin clamp
# ============================================================================

# The core's own file list carries bng_rntirec, which the ue list leaves out
CRC_DIR       := $(BUILD)/dv_crc
CRC_RTL_LIST  := rtl/bng_core.f
CRC_SEED      ?= $(SEED)
CRC_RUN       := +seed=$(CRC_SEED) +verilator+rand+reset+2 +verilator+seed+$(CRC_SEED)

CRC_BIN       := $(CRC_DIR)/Vtb_crc_scan
CRC_TB        := $(DV_DPI) dv/crc/tb_crc_scan.sv
CRC_JOBS      ?= 150

LAG_BIN       := $(CRC_DIR)/tb_crc_lag/Vtb_crc_lag
LAG_TB        := $(DV_COMMON) dv/crc/tb_crc_lag.sv
LAG_DECODES   ?= 400

# No valid job brings the runner-up path 32,767 above the chosen one, so the
# clamp is driven here with metrics set at the final choice
CLAMP_BIN     := $(CRC_DIR)/tb_crc_clamp/Vtb_crc_clamp
CLAMP_TB      := $(DV_COMMON) dv/crc/tb_crc_clamp.sv
CLAMP_RANDOM  ?= 40

TESTS += test-crc-clamp

.PHONY: test-crc-scan test-crc-lag test-crc-clamp

$(CRC_BIN): $(CRC_TB) $(CRC_RTL_LIST) $(DV_RTL_DEPS) dv/crc/crc.mk | model
	$(call dv_build,tb_crc_scan,$(CRC_TB) $(DV_LINK),$(CRC_RTL_LIST))

$(LAG_BIN): $(LAG_TB) $(CRC_RTL_LIST) $(DV_RTL_DEPS) dv/crc/crc.mk
	$(call dv_build,tb_crc_lag,$(LAG_TB),$(CRC_RTL_LIST))

$(CLAMP_BIN): $(CLAMP_TB) $(CRC_RTL_LIST) $(DV_RTL_DEPS) dv/crc/crc.mk
	$(call dv_build,tb_crc_clamp,$(CLAMP_TB),$(CRC_RTL_LIST))

test-crc-scan: $(CRC_BIN)
	@$(call dv_run,tb_crc_scan,$(CRC_BIN) $(CRC_RUN) +jobs=$(CRC_JOBS),$(CRC_DIR)/scan.log)

test-crc-lag: $(LAG_BIN)
	@$(call dv_run,tb_crc_lag,$(LAG_BIN) $(CRC_RUN) +decodes=$(LAG_DECODES),$(CRC_DIR)/lag.log)

test-crc-clamp: $(CLAMP_BIN)
	@$(call dv_run,tb_crc_clamp,$(CLAMP_BIN) $(CRC_RUN) +random=$(CLAMP_RANDOM),$(CRC_DIR)/clamp.log)
