# ============================================================================
# synth.mk : synthesis and static timing on ASAP7
# ============================================================================

FLOW_HOME ?= /opt/orfs/flow

SYN_OUT     := $(BUILD)/synth/$(VARIANT)
SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_PERIOD  := 2604

# Slow corner, regular threshold voltage
SYN_STD_GZ  := $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
               INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
               SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_DFF_LIB := $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYN_MACROS  := $(SYN_LIB_DIR)/fakeram7_2048x39.lib
SYN_STD     := $(patsubst $(SYN_LIB_DIR)/%.gz,$(SYN_OUT)/lib/%,$(SYN_STD_GZ)) $(SYN_DFF_LIB)

SYN_ENV = TMPDIR=/tmp FILE_LIST=$(FILE_LIST) CLOCK_PERIOD=$(SYN_PERIOD) STD_LIBS="$(SYN_STD)" \
          DFF_LIB=$(SYN_DFF_LIB) MACRO_LIBS="$(SYN_MACROS)"

.PHONY: synth sta ports pnr pnr-signoff pnr-report

$(SYN_OUT)/lib/%.lib: $(SYN_LIB_DIR)/%.lib.gz
	@mkdir -p $(@D)
	@gzip -dc $< > $@

synth: variant-check $(SYN_STD)
	@for tool in yosys sta; do command -v $$tool > /dev/null || { echo "synth: $$tool not found" >&2; exit 1; }; done
	@mkdir -p $(SYN_OUT)/$(TOP)
	@echo "synth: $(VARIANT) yosys, top $(TOP), log in $(SYN_OUT)/$(TOP)/yosys.log"
	@$(SYN_ENV) TOP=$(TOP) SYN_OUT=$(SYN_OUT)/$(TOP) yosys -q -l $(SYN_OUT)/$(TOP)/yosys.log -c syn/synth.tcl
	@$(MAKE) --no-print-directory sta
	@sed 's/^/  /' $(SYN_OUT)/$(TOP)/units.rpt

# Timing of the netlist that make synth wrote last for TOP
sta: variant-check $(SYN_STD)
	@command -v sta > /dev/null || { echo "sta: sta not found" >&2; exit 1; }
	@[ -f $(SYN_OUT)/$(TOP)/$(TOP).v ] || { echo "sta: no netlist of $(TOP), run make synth TOP=$(TOP)" >&2; exit 1; }
	@echo "sta: $(VARIANT) at $(SYN_PERIOD) ps, slow corner, top $(TOP)"
	@$(SYN_ENV) TOP=$(TOP) SYN_OUT=$(SYN_OUT)/$(TOP) sta -no_init -no_splash -exit syn/sta.tcl \
	  > $(SYN_OUT)/$(TOP)/sta.log 2>&1 || { tail -n 20 $(SYN_OUT)/$(TOP)/sta.log; exit 1; }
	@echo "sta: $(TOP)"
	@sed 's/^/  /' $(SYN_OUT)/$(TOP)/timing.rpt
	@echo "  paths from inputs to outputs: output, delay, slack"
	@sed 's/^/    /' $(SYN_OUT)/$(TOP)/ports.rpt
	@awk '/^worst (setup|hold) slack/ { n++; if ($$4 < 0 || $$4 ~ /^-/) bad = 1 } \
	  END { if (n != 2) { print "sta: no worst setup and hold slack in timing.rpt"; exit 1 } \
	        if (bad) { print "sta: negative slack"; exit 1 } }' $(SYN_OUT)/$(TOP)/timing.rpt >&2

# Input-to-output paths of the elaborated TOP, without synthesis
ports: variant-check
	@command -v yosys > /dev/null || { echo "ports: yosys not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/elab
	@echo "ports: $(VARIANT) yosys, top $(TOP), log in $(BUILD)/elab/$(VARIANT)-$(TOP)-ports.log"
	@TOP=$(TOP) FILE_LIST=$(FILE_LIST) PORT_PATHS=$(BUILD)/elab/$(VARIANT)-$(TOP)-ports.rpt \
	  yosys -q -l $(BUILD)/elab/$(VARIANT)-$(TOP)-ports.log -c syn/elab.tcl
	@sed 's/^/  /' $(BUILD)/elab/$(VARIANT)-$(TOP)-ports.rpt

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# Units laid out alone, then the shells of the parents, whose sub-units are
# ports (syn/config.mk)
PNR_UNITS := bng_ingress bng_sched bng_ratrec bng_regs bng_dma bng_crc bng_sc_ctrl \
             bng_sc_lane_copy bng_sc_lane_fg bng_list_sort bng_psum_slot bng_sc_order \
             bng_sc_reduce_path bng_chanbuf_llr bng_chanbuf_setup \
             bng_sc_reduce bng_sc_leaf bng_sc_lanes bng_sc bng_list bng_chanbuf bng_top

# Units whose logic differs in the scan build
PNR_SCAN_UNITS := bng_sched bng_regs bng_dma bng_crc bng_rntirec

# Without UNIT, make pnr lays out both builds unless VARIANT is given
PNR_BUILDS := $(if $(filter file undefined,$(origin VARIANT)),ue scan,$(VARIANT))
PNR_ALL    := $(if $(filter ue,$(PNR_BUILDS)),$(PNR_UNITS)) \
              $(if $(filter scan,$(PNR_BUILDS)),$(addprefix scan/,$(PNR_SCAN_UNITS)))

# A unit's layout uses about three processors, a run of every unit all of them
UNIT        ?=
NUM_CORES   ?= $(if $(UNIT),3,$(shell nproc))
PNR_CORNERS := WC BC
PNR_NAME     = $(if $(filter scan,$(VARIANT)),scan/)$(UNIT)
PNR_OUT      = $(abspath $(BUILD))/pnr/$(PNR_NAME)
PNR_RESULTS  = $(PNR_OUT)/results/asap7/$(UNIT)/base
PNR_REPORTS  = $(PNR_OUT)/reports/asap7/$(UNIT)/base
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_OUT) NUM_CORES=$(NUM_CORES) \
               BNG_ROOT=$(CURDIR) BNG_FILE_LIST=$(abspath $(FILE_LIST)) BNG_UNIT=$(UNIT) \
               $(if $(filter scan,$(VARIANT)),VERILOG_TOP_PARAMS="Build BUILD_SCAN")

# Every unit in turn, each in a make of its own, so that one failed unit does
# not stop the others. The flow skips the steps a unit has finished.
pnr: variant-check
ifeq ($(UNIT),)
	@failed=""; \
	for name in $(PNR_ALL); do \
	  build=ue; [ $${name%%/*} = scan ] && build=scan; \
	  $(MAKE) --no-print-directory pnr VARIANT=$$build UNIT=$${name#scan/} NUM_CORES=$(NUM_CORES) \
	    || failed="$$failed $$name"; \
	done; \
	echo "pnr: every unit"; \
	syn/pnr_report $(abspath $(BUILD))/pnr $(PNR_ALL) || failed="$$failed report"; \
	[ -z "$$failed" ] || { echo "pnr: failed:$$failed" >&2; exit 1; }
else
	@command -v openroad > /dev/null || { echo "pnr: openroad not found" >&2; exit 1; }
	@mkdir -p $(PNR_OUT)
	@echo "pnr: $(VARIANT) $(UNIT) on asap7, log in $(PNR_OUT)/flow.log"
	@TMPDIR=/tmp $(PNR_FLOW) > $(PNR_OUT)/flow.log 2>&1 || { tail -n 30 $(PNR_OUT)/flow.log; exit 1; }
	@$(MAKE) --no-print-directory pnr-signoff
	@syn/pnr_report $(abspath $(BUILD))/pnr $(PNR_NAME)
endif

# Sign-off timing, one session per corner
# The flow's own report rule pipes the tool through tee, so its exit status is
# lost. A corner passes only if its summary was written and its log holds no
# library mapping warning. A summary newer than the layout, its parasitics and
# syn/pnr_corners.tcl is kept.
pnr-signoff: variant-check
	@[ -n "$(UNIT)" ] || { echo "pnr-signoff: give the unit, as in make pnr-signoff UNIT=bng_sched" >&2; exit 1; }
	@[ -f $(PNR_RESULTS)/6_final.odb ] || { echo "pnr-signoff: $(UNIT) has no finished layout" >&2; exit 1; }
	@for corner in $(PNR_CORNERS); do \
	  summary=$(PNR_REPORTS)/6_corner_$$corner.rpt; \
	  if [ $$summary -nt $(PNR_RESULTS)/6_final.odb ] && [ $$summary -nt $(PNR_RESULTS)/6_final.spef ] \
	     && [ $$summary -nt syn/pnr_corners.tcl ]; then \
	    echo "pnr: $(UNIT) sign-off timing at $$corner is up to date"; \
	  else \
	    echo "pnr: $(UNIT) sign-off timing at $$corner, log in $(PNR_OUT)/corner_$$corner.log"; \
	    rm -f $$summary; \
	    BNG_CORNER=$$corner TMPDIR=/tmp $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl \
	      RUN_LOG_NAME_STEM=6_corner_$$corner > $(PNR_OUT)/corner_$$corner.log 2>&1 || rm -f $$summary; \
	  fi; \
	  if [ ! -s $$summary ]; then \
	    tail -n 20 $(PNR_OUT)/corner_$$corner.log; echo "pnr-signoff: $(UNIT) at $$corner did not finish" >&2; exit 1; \
	  fi; \
	  if [ ! -f $(PNR_OUT)/corner_$$corner.log ]; then \
	    echo "pnr-signoff: $(UNIT) at $$corner has no log, run it again" >&2; rm -f $$summary; exit 1; \
	  fi; \
	  if grep -E "STA-(0?705|1110|1111)" $(PNR_OUT)/corner_$$corner.log; then \
	    echo "pnr-signoff: $(UNIT) at $$corner has cells or arcs not found in its libraries" >&2; exit 1; \
	  fi; \
	done

pnr-report:
	@syn/pnr_report $(abspath $(BUILD))/pnr $(if $(UNIT),$(PNR_NAME),$(PNR_ALL))
