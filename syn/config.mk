export PLATFORM = asap7

UNIT ?= agr_link
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SDC_FILE = $(dir $(DESIGN_CONFIG))agr_router.sdc

# ram macros of the wrappers
RAM_MACROS = fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow corner for optimization, both corners signed off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the port delays count from the clock at one of the unit's registers (agr_router.sdc)
export PORT_REFERENCE_REGISTER = 1

# hold is repaired on estimated wires, and the margin covers what the extraction of the routed
# wires adds or takes away. The drain unit missed hold at its inputs by 6 ps under 20 ps, and
# the table manager by 1.6 ps once it gained the compute unit's writer port, so both take 50. The ejection unit has some 630 port bits on
# 3,200 cells, and any margin there runs the repair into its buffer limit.
ifneq ($(filter agr_drain agr_table_mgr,$(UNIT)),)
export HOLD_SLACK_MARGIN = 50
else ifeq ($(UNIT),agr_eject)
export HOLD_SLACK_MARGIN = 0
else
export HOLD_SLACK_MARGIN = 20
endif

# floorplan
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# the macro units are mostly macro area, the switch has over 6,000 pins and needs every
# track at the edge, and the reset synchronizer is too small for a floorplan by utilization
ifeq ($(UNIT),agr_reset_sync)
export DIE_AREA = 0 0 30 30
export CORE_AREA = 3 3 27 27
else ifneq ($(filter agr_table_mgr agr_drain agr_link_map agr_table_compute,$(UNIT)),)
export CORE_UTILIZATION = 30
else ifeq ($(UNIT),agr_switch)
export CORE_UTILIZATION = 25
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else
export CORE_UTILIZATION = 40
endif

# the reset is timed from the clock tree on, and the final report adds the figures of the
# layout table
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr_reset.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_signoff.tcl
