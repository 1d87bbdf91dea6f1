# ============================================================================
# clamp.mk : margin saturation of bng_crc
# ============================================================================

# No valid job brings the runner-up path 32,767 above the chosen one, so the
# clamp is driven here with metrics set at the final choice
CLAMP_BIN    := $(CRC_DIR)/tb_crc_clamp/Vtb_crc_clamp
CLAMP_TB     := $(DV_COMMON) dv/crc/tb_crc_clamp.sv
CLAMP_RANDOM ?= 40

TESTS += test-crc-clamp

.PHONY: test-crc-clamp

$(CLAMP_BIN): $(CLAMP_TB) $(CRC_RTL_LIST) $(DV_RTL_DEPS) dv/common/dv.vlt dv/crc/clamp.mk
	@mkdir -p $(dir $@)
	@echo "tb_crc_clamp: building in $(dir $@)"
	@$(CRC_VERILATOR) $(CLAMP_TB) --top-module tb_crc_clamp --Mdir $(dir $@) \
	  > $(dir $@)build.log 2>&1 || { tail -n 40 $(dir $@)build.log; exit 1; }
	@! grep -E '^%Warning.*dv/' $(dir $@)build.log || { rm -f $@; exit 1; }

test-crc-clamp: $(CLAMP_BIN)
	@log=$(CRC_DIR)/clamp.log; \
	if $(CLAMP_BIN) +seed=$(CRC_SEED) +random=$(CLAMP_RANDOM) +verilator+rand+reset+2 \
	     +verilator+seed+$(CRC_SEED) $(SIM_ARGS) > $$log 2>&1 && grep -q '^tb_crc_clamp: PASS' $$log; then \
	  grep '^tb_crc_clamp: PASS' $$log; \
	else \
	  echo "tb_crc_clamp: FAILED, see $$log"; grep -m 3 'FAIL' $$log || tail -n 5 $$log; exit 1; \
	fi
