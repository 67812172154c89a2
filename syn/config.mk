export PLATFORM = asap7
export DESIGN_NAME ?= alt_me_top
export DESIGN_NICKNAME ?= alt_me

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export VERILOG_FILES ?= $(sort $(shell find $(LAYOUT_DIR)/../rtl -name '*.sv'))
export SDC_FILE = $(LAYOUT_DIR)/alt_me.sdc

# memory macros that the ram wrappers can place
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
	fakeram_512x8 fakeram7_256x32 fakeram7_128x64 fakeram_256x64 \
	fakeram_256x128 fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The ram wrappers keep an array of over 4,096 bits in flops where no macro tiling is smaller
# (the interpolation buffers of 5 words of 1,904 bits), so synthesis takes larger arrays.
export SYNTH_MEMORY_MAX_BITS = 16384

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
# A test top with regfile macros routed clean with a halo of 6 um around each macro and not
# with 2 um.
export MACRO_PLACE_HALO = 6 6

# the fake memories have no layout
export GDS_ALLOW_EMPTY = fake.*

# The macro placer leaves pockets of rows between the staggered macros of the 64x64 window
# store that no metal 5 strap of the supply grid reaches, so rows keep 4 um above and below its
# macros. Beside them rows keep 2 um, because the macros' clock pins face lanes of about 6 um
# between macro columns, which a gap of 4 um left without rows and with clock buffers up to
# 60 um from the pins.
ifneq ($(filter win_store64,$(notdir $(WORK_HOME))),)
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 4
endif

# vias kept off the regfile macros' pins
export POST_PDN_TCL = $(LAYOUT_DIR)/macro_vias.tcl

# reset timing starts once placement has buffered the reset nets
export PRE_CTS_TCL = $(LAYOUT_DIR)/time_resets.tcl

# Pins take every track on the TZ engines from 32x32 on, because every second track of the die
# edge gives fewer positions than their ports (13,716 at 32x32).
ifneq ($(filter tz32 tz64,$(notdir $(WORK_HOME))),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The 16x16 interpolation unit met hold at every endpoint after global routing and missed it by
# 0.8 ps at the fast corner after detailed routing, so its hold repair aims 15 ps above zero.
ifneq ($(filter interp16,$(notdir $(WORK_HOME))),)
export HOLD_SLACK_MARGIN = 15
endif
