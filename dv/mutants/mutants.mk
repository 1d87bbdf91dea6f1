# ============================================================================
# mutants.mk : mutant draw and runs
# ============================================================================

# Included by the top Makefile after dv/core/core.mk, dv/list_sort/list_sort.mk
# and dv/top/top.mk, whose binaries are the build steps below.

MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_BUILD   := $(BUILD)/mutants
MUTANT_SEED    ?= 1
MUTANT_JOBS    ?= $(shell nproc)
# Wall-clock limit of each build and test step. A mutant that stops an
# occasion from ending is caught by the top-level testbench's occasion
# watchdog, or at the latest by its test watchdog of 1,000,000 cycles, which
# can take several minutes on a loaded machine.
MUTANT_TIMEOUT ?= 3600

# Rows to run, all when empty
MUTANT_IDS     ?=

# Folder of make test's results on this tree and SEED. When set, they stand
# in for the unmutated runs, which then repeat no test that CI has run.
MUTANT_BASE_FROM ?=

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------

MUTANT_UNITS := bng_sc bng_list bng_crc bng_core bng_ingress bng_ratrec bng_sched bng_regs \
                bng_dma bng_rntirec

# Files of each unit. FILE=TEST sends that file's rows to another test.
MUTANT_FILES_bng_sc      := rtl/bng_sc.sv rtl/bng_sc_ctrl.sv rtl/bng_sc_lanes.sv rtl/bng_sc_lane_copy.sv \
                            rtl/bng_sc_lane_fg.sv rtl/bng_sc_leaf.sv \
                            rtl/bng_sc_label.sv rtl/bng_sc_order.sv rtl/bng_sc_reduce.sv \
                            rtl/bng_sc_reduce_path.sv
MUTANT_FILES_bng_list    := rtl/bng_list.sv rtl/bng_psum.sv rtl/bng_psum_slot.sv \
                            rtl/bng_list_sort.sv=test-list-sort
MUTANT_FILES_bng_crc     := rtl/bng_crc.sv rtl/bng_crc_table.sv rtl/bng_crc_queue.sv \
                            rtl/bng_crc_paths.sv rtl/bng_crc_pkg.sv
MUTANT_FILES_bng_core    := rtl/bng_chanbuf.sv rtl/bng_chanbuf_llr.sv rtl/bng_chanbuf_setup.sv
MUTANT_FILES_bng_ingress := rtl/bng_ingress.sv
MUTANT_FILES_bng_ratrec  := rtl/bng_ratrec.sv rtl/bng_ratrec_code.sv rtl/bng_ratrec_combine.sv \
                            rtl/bng_ratrec_deint.sv rtl/bng_ratrec_frozen.sv
MUTANT_FILES_bng_sched   := rtl/bng_sched.sv rtl/bng_sched_enum.sv rtl/bng_sched_endq.sv \
                            rtl/bng_sched_scan.sv=test-sched-scan
MUTANT_FILES_bng_regs    := rtl/bng_regs.sv
MUTANT_FILES_bng_dma     := rtl/bng_dma.sv rtl/bng_dma_format.sv rtl/bng_fifo.sv
MUTANT_FILES_bng_rntirec := rtl/bng_rntirec.sv

# Rows per unit: control, then data. 15 of the 30 are control.
MUTANT_SHARE_bng_sc      := 2 3
MUTANT_SHARE_bng_list    := 2 2
MUTANT_SHARE_bng_crc     := 2 2
MUTANT_SHARE_bng_core    := 1 0
MUTANT_SHARE_bng_ingress := 2 1
MUTANT_SHARE_bng_ratrec  := 1 2
MUTANT_SHARE_bng_sched   := 2 2
MUTANT_SHARE_bng_regs    := 1 1
MUTANT_SHARE_bng_dma     := 1 1
MUTANT_SHARE_bng_rntirec := 1 1

MUTANT_TEST_bng_sc      := test-core
MUTANT_TEST_bng_list    := test-core
MUTANT_TEST_bng_crc     := test-core
MUTANT_TEST_bng_core    := test-core
MUTANT_TEST_bng_ingress := test-top
MUTANT_TEST_bng_ratrec  := test-top
MUTANT_TEST_bng_sched   := test-top
MUTANT_TEST_bng_regs    := test-top
MUTANT_TEST_bng_dma     := test-top
MUTANT_TEST_bng_rntirec := test-crc-scan

# Build step of each test, as a target inside a copy built with BUILD=build.
# Jobs start in this order, the slowest build first.
MUTANT_STEPS := test-top=test-top-build \
                test-core=$(patsubst $(BUILD)/%,build/%,$(CORE_BIN)) \
                test-ratrec-cycles=$(patsubst $(BUILD)/%,build/%,$(RATREC_BIN)) \
                test-list-sort=$(patsubst $(BUILD)/%,build/%,$(LIST_SORT_BIN)) \
                test-crc-scan=$(patsubst $(BUILD)/%,build/%,$(CRC_BIN)) \
                test-crc-lag=$(patsubst $(BUILD)/%,build/%,$(LAG_BIN)) \
                test-sched-scan=$(patsubst $(BUILD)/%,build/%,$(SCHED_BIN))

# Model folders of each test under BUILD, comma separated, which the
# unmutated copy takes over instead of building the same models again
MUTANT_REUSE := test-top=$(patsubst $(BUILD)/%,%,$(TOP_BUILD)) \
                test-core=$(patsubst $(BUILD)/%,%,$(CORE_DIR)) \
                test-ratrec-cycles=$(patsubst $(BUILD)/%,%,$(RATREC_DIR)) \
                test-list-sort=$(patsubst $(BUILD)/%,%,$(LIST_SORT_DIR)),$(patsubst $(BUILD)/%,%,$(LIST_DIR)) \
                test-crc-lag=$(patsubst $(BUILD)/%,%,$(CRC_DIR))/tb_crc_lag

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: mutants mutants-draw

# Without MUTANT_IDS the simulation rows of dv/formal/faults.tsv follow, each
# of which must fire its concurrent assertion in its test
mutants:
	@status=0; \
	MUTANT_TABLE=$(MUTANT_TABLE) MUTANT_BUILD=$(MUTANT_BUILD) MUTANT_JOBS=$(MUTANT_JOBS) \
	  MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MUTANT_SEED_RUN=$(SEED) MUTANT_STEPS="$(MUTANT_STEPS)" \
	  MUTANT_MAIN_BUILD=$(BUILD) MUTANT_REUSE="$(MUTANT_REUSE)" MUTANT_BASE_FROM=$(MUTANT_BASE_FROM) \
	  dv/mutants/run.sh $(MUTANT_IDS) || status=1; \
	$(if $(MUTANT_IDS),,$(FORMAL_ENV) FORMAL_JOBS=$(MUTANT_JOBS) dv/formal/run.sh faults sim || status=1;) \
	exit $$status

# Draws only the rows a unit is missing, so a second draw adds nothing
mutants-draw:
	@$(foreach unit,$(MUTANT_UNITS),MUTANT_TABLE=$(MUTANT_TABLE) dv/mutants/draw.sh $(unit) $(MUTANT_TEST_$(unit)) \
	  $(MUTANT_SHARE_$(unit)) $(MUTANT_SEED) $(MUTANT_FILES_$(unit));)
