# ============================================================================
# config.mk : OpenROAD flow settings for one unit on ASAP7
# ============================================================================

# BNG_ROOT, BNG_FILE_LIST and BNG_UNIT come from make pnr

export PLATFORM    = asap7
export DESIGN_NAME = $(BNG_UNIT)

# ----------------------------------------------------------------------------
# Sources and constraints
# ----------------------------------------------------------------------------

BNG_LIST := $(shell sed 's://.*::' $(BNG_FILE_LIST))

export VERILOG_FILES        = $(addprefix $(BNG_ROOT)/,$(filter %.sv,$(BNG_LIST))) \
                              $(BNG_ROOT)/syn/bng_ram_macro_2048x48.sv
export VERILOG_INCLUDE_DIRS = $(BNG_ROOT)/rtl
export VERILOG_DEFINES      = -D BNG_RAM_MACRO $(patsubst +define+%,-D %,$(filter +define+%,$(BNG_LIST)))
export SDC_FILE             = $(BNG_ROOT)/syn/bng.sdc

# The flow buffers the reset, so its recovery and removal are timed
export BNG_RESET_BUFFERED = 1

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Adders are left to ABC, as in make synth, which maps to the SDC's period
export ADDER_MAP_FILE         =
export ABC_CLOCK_PERIOD_IN_PS = $(shell sed -n 's/^set period *//p' $(SDC_FILE))

# Constant tables read as ROMs
# Yosys infers two constant tables of bng_crc as memories, the syndrome seeds
# (256 x 24) and the interleaver walk of bng_crc_table (64 x 156), and the
# flow refuses a memory above 4,096 bits. Being constant, they map to logic,
# as in make synth, so the limit is raised to the larger table.
ifeq ($(BNG_UNIT),bng_crc)
export SYNTH_MEMORY_MAX_BITS = 9984
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

# The flow builds its timing graph from the WC cells. Sign-off timing is run
# again per corner with that corner's libraries alone (make pnr-signoff).
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

BNG_MACRO_UNITS = bng_ingress bng_top

ifneq ($(filter $(BNG_UNIT),$(BNG_MACRO_UNITS)),)
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
endif

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION       = 40
export CORE_ASPECT_RATIO      = 1

# Units with more ports than a die at 40 percent has room for
# These get a die with no more than about ten pins per micron of perimeter.
# At 19 pins per micron the router still had seven violations in bng_sc_ctrl
# after eight iterations.
BNG_PIN_UTILIZATION = bng_sc_ctrl:10 bng_sc_lane_fg:5 bng_sc_order:20

ifneq ($(filter $(BNG_UNIT):%,$(BNG_PIN_UTILIZATION)),)
export CORE_UTILIZATION = $(patsubst $(BNG_UNIT):%,%,$(filter $(BNG_UNIT):%,$(BNG_PIN_UTILIZATION)))
endif
export PLACE_DENSITY_LB_ADDON = 0.20

# Pins on two layer pairs
# A unit alone has far more ports than its area gives room for at the default
# spacing (3,112 pins of bng_sc_ctrl against 1,652 places), so the pins use the
# upper layers as well. Pins are two tracks apart where they fit, because at
# one track the router of bng_dma left two M5 spacing violations between clk_i
# and its neighbouring pins. The units with a pin utilization above keep one.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7

ifneq ($(filter $(BNG_UNIT):%,$(BNG_PIN_UTILIZATION)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
endif
