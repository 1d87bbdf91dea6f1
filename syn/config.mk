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

# Arrays the flow reads as memories
# The flow refuses a memory above 4,096 bits. Yosys infers four arrays of these
# units as memories, none of which is a RAM: the syndrome seeds (256 x 24) and
# interleaver walk (64 x 156) of bng_crc are constant tables, and the channel
# LLRs (2 x 4,096) and node labels (2 x 3,069) of the channel buffers are
# registers read whole in every cycle. All of them map to logic and flops, as
# in make synth, so the limit of each unit is raised to its largest array.
BNG_MEMORY_BITS = bng_crc:9984 bng_chanbuf_llr:8192 bng_chanbuf_setup:6138

ifneq ($(filter $(BNG_UNIT):%,$(BNG_MEMORY_BITS)),)
export SYNTH_MEMORY_MAX_BITS = $(patsubst $(BNG_UNIT):%,%,$(filter $(BNG_UNIT):%,$(BNG_MEMORY_BITS)))
endif

# ----------------------------------------------------------------------------
# Shells
# ----------------------------------------------------------------------------

# A parent's own logic is laid out as a shell. Its sub-units, listed below per
# parent, are black boxes whose pins syn/pnr_shell.tcl turns into ports of the
# parent, so the nets between them get the SDC's port budgets. bng_core and
# bng_psum hold no logic of their own and have no shell.
BNG_SHELL.bng_top       = bng_regs bng_ingress bng_sched bng_ratrec bng_core bng_dma
BNG_SHELL.bng_sc        = bng_sc_ctrl bng_sc_lanes bng_sc_leaf
BNG_SHELL.bng_sc_lanes  = bng_sc_lane_copy bng_sc_lane_fg
BNG_SHELL.bng_sc_leaf   = bng_sc_reduce bng_sc_order
BNG_SHELL.bng_sc_reduce = bng_sc_reduce_path
BNG_SHELL.bng_list      = bng_list_sort bng_psum
BNG_SHELL.bng_chanbuf   = bng_chanbuf_llr bng_chanbuf_setup

ifneq ($(BNG_SHELL.$(BNG_UNIT)),)
export SYNTH_BLACKBOXES       = $(BNG_SHELL.$(BNG_UNIT))
export SYNTH_CANONICALIZE_TCL = $(BNG_ROOT)/syn/pnr_shell.tcl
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
BNG_PIN_UTILIZATION = bng_sc_ctrl:10 bng_sc_lane_fg:5 bng_sc_order:20 bng_psum_slot:8 bng_sc_lanes:5 bng_sc_leaf:18

ifneq ($(filter $(BNG_UNIT):%,$(BNG_PIN_UTILIZATION)),)
export CORE_UTILIZATION = $(patsubst $(BNG_UNIT):%,%,$(filter $(BNG_UNIT):%,$(BNG_PIN_UTILIZATION)))
endif
export PLACE_DENSITY_LB_ADDON = 0.20

# Units whose wiring, not their pins, sets the area
# The deinterleaver of bng_ratrec picks 16 of 512 combined LLRs per channel
# word. At 40 percent the first pass of the detailed router left 14,113
# violations in it, so the unit gets more room and a lower placement density.
BNG_ROUTE_UTILIZATION = bng_ratrec:30

ifneq ($(filter $(BNG_UNIT):%,$(BNG_ROUTE_UTILIZATION)),)
export CORE_UTILIZATION       = $(patsubst $(BNG_UNIT):%,%,$(filter $(BNG_UNIT):%,$(BNG_ROUTE_UTILIZATION)))
export PLACE_DENSITY_LB_ADDON = 0.10
endif

# Shells of a few cells
# At 40 percent the die of bng_sc, whose own logic is a 4-bit decrement, is
# 1.1 um wide, too narrow for the M6 straps of the power grid.
BNG_SMALL_UTILIZATION = bng_sc:10

ifneq ($(filter $(BNG_UNIT):%,$(BNG_SMALL_UTILIZATION)),)
export CORE_UTILIZATION = $(patsubst $(BNG_UNIT):%,%,$(filter $(BNG_UNIT):%,$(BNG_SMALL_UTILIZATION)))
endif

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
