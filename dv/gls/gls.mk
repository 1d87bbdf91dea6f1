# ============================================================================
# gls.mk : gate-level checks of the synthesized ue build
# ============================================================================

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# The netlist is the one make synth writes for the whole ue build. The
# testbench packages come from the RTL file list, and GLS_RTL may add RTL
# modules for a netlist of a unit alone.
GLS_OUT      := $(BUILD)/gls
GLS_NETLIST  ?= $(BUILD)/synth/ue/bng_top/bng_top.v
GLS_PACKAGES := $(filter %_pkg.sv,$(shell sed 's://.*::' rtl/bng_ue.f))
GLS_RTL      ?= $(GLS_PACKAGES)
GLS_CELLS    := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v))

# Verilator takes the combinational cells from the platform and the flops from
# dv/gls/bng_gls_flops.sv, and fails on a flop cell that file does not model
GLS_FLOPS    := dv/gls/bng_gls_flops.sv
GLS_VL_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v,$(GLS_CELLS)) $(GLS_FLOPS)
GLS_MACRO    ?= dv/gls/fakeram7_2048x39.sv

# Top-level test run on the netlist, its seed and further plusargs.
# SIM_ARGS is not passed, because it names a coverage data file for every run.
GLS_TEST     ?= single
GLS_SEED     ?= $(SEED)
GLS_ARGS     ?=

# Memory of one netlist cell in the Icarus and Verilator builds, measured
# on bng_sc_leaf. A build that the memory available cannot hold is not
# started, and the target fails.
GLS_ICARUS_KB    ?= 11
GLS_VERILATOR_KB ?= 23

GLS_SIM      := $(GLS_OUT)/obj/Vbng_top_tb
GLS_TB       = $(filter-out $(COV_CHECKERS),$(TOP_TB_SOURCES))

GLS_VERILATOR_FLAGS = --binary -j 2 $(VERILATOR_GROUPS) $(TOP_VERILATOR_SIM) -Wno-SPECIFYIGN \
  --top-module bng_top_tb -DBNG_GLS -Mdir $(GLS_OUT)/obj $(TOP_VERILATOR_LINK)

# $(call gls_memory,<target>,<KB per cell>)
gls_memory = cells=$$(cat $(GLS_NETLIST) | grep -cE '^ +[A-Za-z0-9]+_ASAP7_75t_R ' || true); \
  need=$$((cells * $(2) / 1024)); \
  free=$$(awk '/^MemAvailable/ { print int($$2 / 1024) }' /proc/meminfo); \
  echo "$(1): $$cells cells, about $$need MB to build, $$free MB available"; \
  [ $$cells -gt 0 ] || { echo "$(1): no ASAP7 cells in $(GLS_NETLIST)" >&2; exit 1; }; \
  [ $$need -lt $$free ] || { echo "$(1): not enough memory, the build is not started" >&2; exit 1; }

.PHONY: gls gls-reset gls-test gls-check

gls: gls-reset gls-test

gls-check:
	@[ $(VARIANT) = ue ] || { echo "gls: only the ue build is checked at gate level" >&2; exit 1; }
	@for tool in iverilog vvp verilator; do command -v $$tool > /dev/null || { echo "gls: $$tool not found" >&2; exit 1; }; done
	@for file in $(GLS_NETLIST); do [ -s $$file ] || { echo "gls: netlist $$file not found, run make synth" >&2; exit 1; }; done
	@[ -n "$(GLS_CELLS)" ] || { echo "gls: ASAP7 cell models not found in $(FLOW_HOME)" >&2; exit 1; }
	@mkdir -p $(GLS_OUT)

# ----------------------------------------------------------------------------
# Reset from X in Icarus
# ----------------------------------------------------------------------------

gls-reset: gls-check
	@$(call gls_memory,gls-reset,$(GLS_ICARUS_KB))
	@echo "gls-reset: iverilog, $(GLS_NETLIST), log in $(GLS_OUT)/reset.log"
	@/usr/bin/time -f "gls-reset: compiled in %e s, %M KB" iverilog -g2012 -s bng_gls_tb -o $(GLS_OUT)/reset.vvp \
	  dv/gls/bng_gls_tb.sv $(GLS_NETLIST) $(GLS_CELLS) $(GLS_MACRO) > $(GLS_OUT)/reset_build.log 2>&1 || \
	  { grep -v '^.*: sorry: ifnone' $(GLS_OUT)/reset_build.log | tail -n 20; exit 1; }
	@tail -n 1 $(GLS_OUT)/reset_build.log
	@/usr/bin/time -f "gls-reset: simulated in %e s, %M KB" vvp -n $(GLS_OUT)/reset.vvp > $(GLS_OUT)/reset.log 2>&1 || true
	@grep -E '^bng_gls_tb|ERROR|FATAL|gls-reset' $(GLS_OUT)/reset.log | head -n 30
	@grep -q '^bng_gls_tb: PASS' $(GLS_OUT)/reset.log

# ----------------------------------------------------------------------------
# Top-level test in Verilator
# ----------------------------------------------------------------------------

# The testbench's binds of property checkers and cover points reach into the
# RTL, so they are left out, and BNG_GLS drops the Build parameter
$(GLS_SIM): $(TOP_REGS) $(GLS_TB) $(TOP_TB_HEADERS) $(wildcard $(GLS_NETLIST)) $(GLS_RTL) $(GLS_MACRO) $(GLS_FLOPS) \
            dv/gls/gls.mk | model gls-check
	@$(call gls_memory,gls-test,$(GLS_VERILATOR_KB))
	@echo "gls-test: verilator, log in $(GLS_OUT)/build.log"
	@/usr/bin/time -f "gls-test: built in %e s, %M KB" verilator $(GLS_VERILATOR_FLAGS) \
	  $(GLS_RTL) $(GLS_NETLIST) $(GLS_VL_CELLS) $(GLS_MACRO) $(GLS_TB) \
	  > $(GLS_OUT)/build.log 2>&1 || { tail -n 40 $(GLS_OUT)/build.log; exit 1; }
	@tail -n 1 $(GLS_OUT)/build.log

gls-test: gls-check $(GLS_SIM)
	@log=$(GLS_OUT)/$(GLS_TEST).log; \
	  /usr/bin/time -f "gls-test: ran in %e s, %M KB" $(GLS_SIM) +TEST=$(GLS_TEST) +SEED=$(GLS_SEED) \
	    +verilator+seed+$(GLS_SEED) +verilator+rand+reset+2 $(GLS_ARGS) > $$log 2>&1 || true; \
	  grep -E '^(TEST|WAIT)|ERROR|Assertion|%Error|gls-test' $$log | head -n 20; \
	  grep -q "^TEST $(GLS_TEST) PASS" $$log
