# ============================================================================
# config.mk : layout of pa_top and its units on ASAP7
# ============================================================================

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# ---- Design ----
# LAYOUT_TOP names the block, pa_top or the flat-port wrapper of a unit.
LAYOUT_TOP ?= pa_top

export PLATFORM         = asap7
export DESIGN_NAME      = $(LAYOUT_TOP)
export DESIGN_NICKNAME  = $(LAYOUT_TOP)

# The sources are read only where the flow synthesizes the design itself;
# the project's make passes its own netlist instead.
SOURCE_LISTS = $(REPO_DIR)/rtl/pa_rtl.f $(SYN_DIR)/units/pa_units.f

export VERILOG_FILES      = $(addprefix $(REPO_DIR)/,$(shell sed -e 's,//.*,,' -e 's,\#.*,,' $(SOURCE_LISTS)))
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE           = $(SYN_DIR)/pa_top.sdc

# ---- Corners ----
# Timing closes at the slow corner and hold is checked at the fast one too.
# The constraints give each corner its own port latencies, so the stages
# that repair hold time each corner as a scene of its own mode
# (timing_modes.tcl). The stages before the clock tree time setup at the
# slow corner alone, with its port latencies.
export CORNER       = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export PRE_CTS_TCL          = $(SYN_DIR)/timing_modes.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/timing_modes.tcl

# ---- Macros ----
MACRO_NAMES = fakeram7_256x256 fakeram7_256x32 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have no layout, so their GDS cells stay empty.
export GDS_ALLOW_EMPTY  = fake.*

# ---- Floorplan and placement ----
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ---- Pins ----
# A channel memory of the tracker has about 10,000 ports and a lane about
# 3,500, more than one layer a side holds at the default spacing on dies of
# their size. Pins therefore take two layers a side, one track apart.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# ---- Timing repair ----
# Repair works on estimated wires and clock trees, after the clock tree and
# again after global routing, and the extracted layout loses hold against
# both estimates. In the fourteen unit layouts repaired to 30 ps, the paths
# left within 10 ps of the margin lost at most 23.1 ps of hold at the fast
# corner from the estimate after the clock tree and 26.5 ps from the one
# after global routing, on flop-to-output paths of pa_nc and pa_trk_code.
# Flop-to-flop paths lost at most 24.1 ps and input paths 1.5 ps. At the
# slow corner only input paths came that close, and they lost at most
# 4.1 ps. Paths into the macros lost up to 74.6 ps, but none of them sat
# within 10 ps of the margin. Hold is therefore repaired to a margin of 30 ps
# beyond the hold uncertainty of the SDC, the worst loss seen near the margin
# and 3.5 ps to spare.
export HOLD_SLACK_MARGIN = 30

# Hold repair after the clock tree may add as many buffers as there are
# cells. The flow's own repair stops at 20 %, which pa_fft, pa_ctrl and the
# tracker's input unit and record FIFO pass (see repair_hold.tcl).
export HOLD_BUFFER_PERCENT = 100
export POST_CTS_TCL        = $(SYN_DIR)/repair_hold.tcl
