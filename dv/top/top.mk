# ============================================================================
# top.mk : top-level testbench of bng_top
# ============================================================================

TOP_DIR   := dv/top
TOP_BUILD := $(BUILD)/dv_top$(if $(filter scan,$(VARIANT)),_scan)
TOP_OBJ   := $(TOP_BUILD)/obj
TOP_SIM   := $(TOP_OBJ)/Vbng_top_tb
TOP_REGS  := $(TOP_BUILD)/bng_regs.svh

# Tests run by make test-top, each also by name (make test-top-<name>). A
# run named <test>@<seed> takes that seed instead of SEED. The latency test
# fails on a figure above the requirement, on a wrong record and on a figure
# it cannot measure.
TOP_TESTS := single multi none rnti_slots dup_rnti merge_share invalid saturated \
             payload_sizes big_e rm_boundary random stale_fill abandon_idle all_invalid \
             abort_first rego_fill new_mid_search go_go_go small_ring ring_full axi_error \
             reset_fill reset_halt reset_decode reset_first short_fill fill_stall \
             reuse_rr_fill go_full cut_fill overflow no_marker registers two_cores \
             merge_levels new_both_busy ring_both reset_both reset_both_halt latency \
             neg_margin abort_at_start first_beat_start go_at_start both_finish

# The random occasion test of each build also runs on these fixed seeds
TOP_RANDOM_SEEDS := 1 2 3 4 5 6 8 9 10 11 17 21
TOP_RANDOM_TEST   = $(if $(filter scan,$(VARIANT)),scan_rnti,random)
TOP_RUNS          = $(TOP_TESTS) $(addprefix $(TOP_RANDOM_TEST)@,$(TOP_RANDOM_SEEDS))

# Register and counter tests run in both builds, and the scan build runs
# them with its own tests in place of the ue occasion tests
TOP_REG_TESTS  := reg_header reg_errors counters counter_clear irq_clear ring_race ctrl_race halt_pressure \
                  go_race ctrl_read reset_apb ring_resize discard_fill go_handoff \
                  reg_access fill_status go_discard discard_owned abort_discard counter_saturate
TOP_SCAN_TESTS := scan_rnti scan_threshold scan_limit scan_noise scan_new_occasion scan_reset \
                  scan_reset_first scan_reset_held scan_both_finish
ifeq ($(VARIANT),scan)
TOP_TESTS := $(TOP_SCAN_TESTS) $(TOP_REG_TESTS)
else
TOP_TESTS += $(TOP_REG_TESTS)
endif

TOP_TB_SOURCES := \
  dv/common/bng_dpi_pkg.sv \
  dv/common/bng_tb_pkg.sv \
  $(TOP_DIR)/bng_occ_pkg.sv \
  $(TOP_DIR)/bng_occ_scan_pkg.sv \
  $(TOP_DIR)/bng_reset_if.sv \
  $(TOP_DIR)/bng_stream_if.sv \
  $(TOP_DIR)/bng_apb_if.sv \
  $(TOP_DIR)/bng_axi_if.sv \
  $(TOP_DIR)/bng_top_tb_pkg.sv \
  $(TOP_DIR)/bng_top_tb.sv

TOP_TB_HEADERS := $(wildcard $(TOP_DIR)/*.svh)

TOP_RTL_LIST    ?= $(FILE_LIST)
TOP_RTL_SOURCES  = $(filter %.sv,$(shell sed 's://.*::' $(TOP_RTL_LIST) 2>/dev/null))
TOP_SCAN        := $(if $(filter scan,$(VARIANT)),1,0)

# Threads of the Verilator build, 0 for one per core
TOP_BUILD_JOBS  ?= 0

# Runs of test-top at a time. TOP_STOP_ON_FAIL starts no run after the
# first failure and stops each run at its first error, as the mutant runs
# do, since any error fails the test.
TOP_JOBS         ?= $(shell nproc)
TOP_STOP_ON_FAIL ?=
TOP_PLUSARGS     := $(if $(TOP_STOP_ON_FAIL),+MAX_ERRORS=1)

# Runs that take longest start first, so a parallel test-top does not wait
# on one of them at its end. A run that stops at the first failure keeps the
# list order, which puts the short tests first.
TOP_LONG_RUNS ?= latency irq_clear counter_clear ctrl_race ring_race counters fill_stall $(TOP_RANDOM_TEST) \
                 $(addprefix $(TOP_RANDOM_TEST)@,$(TOP_RANDOM_SEEDS)) ring_both abandon_idle reuse_rr_fill \
                 new_both_busy scan_limit scan_noise scan_reset scan_new_occasion

# Simulation and link options, shared with the netlist build of make gls
TOP_VERILATOR_SIM  := --timing --assert --timescale 1ps/1ps \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
TOP_VERILATOR_LINK := -o Vbng_top_tb +incdir+rtl +incdir+$(TOP_DIR) +incdir+$(TOP_BUILD) \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" -CFLAGS -I$(abspath model) \
  -LDFLAGS "-L$(abspath model/build) -lbng_model -Wl,-rpath,$(abspath model/build) -lm"

TOP_VERILATOR_FLAGS := --binary -j $(TOP_BUILD_JOBS) $(VERILATOR_GROUPS) $(TOP_VERILATOR_SIM) \
  --top-module bng_top_tb -GScanBuild=$(TOP_SCAN) -Mdir $(TOP_OBJ) $(TOP_VERILATOR_LINK)

.PHONY: test-top test-top-build lint-top

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

# Register map as SV constants, from the register header the software uses
$(TOP_REGS): sw/bng_regs.h
	@mkdir -p $(TOP_BUILD)
	@{ echo "// Generated from sw/bng_regs.h by dv/top/top.mk, do not edit"; \
	  $(CC) -dM -E -x c $< | sed -n -E 's/^#define (BNG_[A-Z0-9_]+) +(.+)$$/\1 \2/p' | sort | \
	  sed -E "s/0x([0-9A-Fa-f]+)u/32'h\1/g; s/\b([0-9]+)u\b/32'd\1/g; \
	          s/^([A-Z0-9_]+) (.*)$$/localparam int unsigned \1 = \2;/"; } > $@

$(TOP_SIM): $(TOP_REGS) $(TOP_TB_SOURCES) $(TOP_TB_HEADERS) $(wildcard $(TOP_RTL_LIST)) $(TOP_RTL_SOURCES) \
            $(wildcard dv/formal/*.sv dv/formal/*.svh dv/formal/*.f) model/bng_occ.h model/bng_occ_scan.h | model variant-check
	@mkdir -p $(TOP_BUILD)
	verilator $(TOP_VERILATOR_FLAGS) -f $(TOP_RTL_LIST) $(DV_CHECKERS) $(TOP_TB_SOURCES) \
	  > $(TOP_BUILD)/build.log 2>&1 || { tail -40 $(TOP_BUILD)/build.log; exit 1; }

test-top-build: $(TOP_SIM)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# One run: $(call top_run,<run>) leaves the log in TOP_BUILD and fails
# unless the simulator exits cleanly with a PASS line
top_run = run=$(1); test=$${run%@*}; seed=$${run\#$$test}; seed=$${seed\#@}; seed=$${seed:-$(SEED)}; \
  $(TOP_SIM) +TEST=$$test +SEED=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 $(TOP_PLUSARGS) $(SIM_ARGS) \
  > $(TOP_BUILD)/$$run.log 2>&1 && grep -q "^TEST $$test PASS" $(TOP_BUILD)/$$run.log

test-top-%: $(TOP_SIM)
	@status=0; $(call top_run,$*) || status=$$?; \
	  grep -E '^(TEST|LATENCY|WAIT)|ERROR|Assertion|%Error' $(TOP_BUILD)/$*.log | head -20; \
	  exit $$status

# Each run leaves PASS or FAIL with its seconds, or SKIPPED, in
# TOP_BUILD/runs/<run>, and the results are printed in list order once every
# run has ended. A run with no result counts as failed.
TOP_ORDER = $(if $(TOP_STOP_ON_FAIL),$(TOP_RUNS), \
              $(foreach run,$(TOP_LONG_RUNS),$(filter $(run),$(TOP_RUNS))) $(filter-out $(TOP_LONG_RUNS),$(TOP_RUNS)))
TOP_ONE   = if [ -n "$(TOP_STOP_ON_FAIL)" ] && [ -e $(TOP_BUILD)/runs/stop ]; then \
              echo SKIPPED > $(TOP_BUILD)/runs/$$1; exit 0; fi; \
            if $(call top_run,$$1); then echo "PASS $$SECONDS" > $(TOP_BUILD)/runs/$$1; \
            else echo "FAIL $$SECONDS" > $(TOP_BUILD)/runs/$$1; touch $(TOP_BUILD)/runs/stop; fi

test-top: $(TOP_SIM)
	@rm -rf $(TOP_BUILD)/runs && mkdir -p $(TOP_BUILD)/runs
	@printf '%s\n' $(TOP_ORDER) | xargs -P $(TOP_JOBS) -n 1 bash -c '$(TOP_ONE)' run
	@pass=0; fail=0; skipped=0; failed=""; \
	for each in $(TOP_RUNS); do \
	  read -r result seconds 2>/dev/null < $(TOP_BUILD)/runs/$$each || result=none; \
	  case $$result in \
	    PASS) pass=$$((pass + 1)); echo "test-top: $$each PASS, $$seconds s" ;; \
	    SKIPPED) skipped=$$((skipped + 1)); echo "test-top: $$each not run, stopped at the first failure" ;; \
	    FAIL) fail=$$((fail + 1)); failed="$$failed $$each"; echo "test-top: $$each FAIL, $$seconds s, see $(TOP_BUILD)/$$each.log"; \
	          grep -m 1 -E 'ERROR|%Error|%Fatal' $(TOP_BUILD)/$$each.log || true ;; \
	    *) fail=$$((fail + 1)); failed="$$failed $$each"; echo "test-top: $$each FAIL, no result" ;; \
	  esac; \
	  grep -h '^LATENCY' $(TOP_BUILD)/$$each.log 2>/dev/null || true; \
	done; \
	[ $$skipped -eq 0 ] || failed="$$failed, $$skipped not run"; \
	echo "test-top: $$pass passed, $$fail failed$${failed:+:}$$failed"; \
	[ $$fail -eq 0 ]

# ----------------------------------------------------------------------------
# Lint of the testbench files
# ----------------------------------------------------------------------------

# Warnings in the RTL belong to the lint target, so only dv/top is judged here
lint-top: $(TOP_REGS) | variant-check
	@verilator --lint-only -Wall -Wno-fatal --timing --assert --timescale 1ps/1ps \
	  --top-module bng_top_tb -GScanBuild=$(TOP_SCAN) +incdir+rtl +incdir+$(TOP_DIR) +incdir+$(TOP_BUILD) \
	  rtl/lint.vlt $(TOP_DIR)/top.vlt -f $(TOP_RTL_LIST) $(DV_CHECKERS) $(TOP_TB_SOURCES) \
	  > $(TOP_BUILD)/lint.log 2>&1 || { tail -20 $(TOP_BUILD)/lint.log; exit 1; }
	@! grep -A2 -E '^%(Warning|Error)[^ ]*: *$(TOP_DIR)/' $(TOP_BUILD)/lint.log
	@echo "lint-top: $(TOP_DIR) clean under -Wall"
