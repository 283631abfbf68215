# Layout of one unit on ASAP7, set by UNIT and BUILD.

UNIT  ?= ndp_tcp
BUILD ?= large

SYN_HOME  := $(realpath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT_HOME := $(abspath $(SYN_HOME)/../build/pnr/$(BUILD)/$(UNIT))

export DESIGN_NAME     = $(UNIT)_unit
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM        = asap7
export WORK_HOME       = $(UNIT_HOME)/flow

export SDC_FILE            = $(SYN_HOME)/ndp.sdc
export SYNTH_NETLIST_FILES = $(UNIT_HOME)/synth/$(UNIT)_unit.v

# RAM MACROS
# Every macro of the platform is read, as each unit uses its own subset.
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# CORNER MODES
# Each corner is timed in a mode of its own, so that the virtual clock of the port
# delays follows that corner's clock tree (corner_modes.tcl). The platform sets its
# own PLATFORM_TCL after this file, hence the override.
override export PLATFORM_TCL = $(SYN_HOME)/corner_libraries.tcl
export LAYER_PARASITICS_FILE = $(SYN_HOME)/corner_modes.tcl

# FLOORPLAN AND PLACEMENT
UTILIZATION_ndp_regs = 25
UTILIZATION_ndp_pbuf = 30
UTILIZATION_ndp_flow = 40
UTILIZATION_ndp_scan = 50

# The AXI arbiter has 3,705 pins for its 1,300 um2 of cells, and the pin
# placer needs a die edge of about 89 um to seat them two tracks apart.
UTILIZATION_ndp_axi_arb = 15

export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),40)
export CORE_ASPECT_RATIO = 1
export MACRO_PLACE_HALO = 2 2

# The dispatcher has 17,783 ports, and M5 at two tracks a pin holds about
# 4,980 on one edge of its die. Its pins take M5 and M7 on the top and bottom
# edges and M6 on the left and right, where M6 passes over the macro columns
# because the macros block M1 to M4 only.
PINS_OVER_MACROS_ndp_disp = 1

# Macros stand in columns at the left and right edges of the core
# (macro_place.tcl), so ports go on the top and bottom edges.
HAS_MACROS := $(shell grep -l -m1 -E '^ *fake(ram|regfile)' $(SYNTH_NETLIST_FILES) 2>/dev/null)
ifneq ($(HAS_MACROS),)
export POST_MACRO_PLACE_TCL = $(SYN_HOME)/macro_place.tcl
ifeq ($(PINS_OVER_MACROS_$(UNIT)),)
export PLACE_PINS_ARGS      = -exclude left:* -exclude right:*
endif
endif

ifneq ($(PINS_OVER_MACROS_$(UNIT)),)
export IO_PLACER_H = M6
export IO_PLACER_V = M5 M7
endif

export PLACE_DENSITY_LB_ADDON = 0.10

# TIMING REPAIR
export HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 0

# The units with RAM macro columns stopped at the same hold cap as the
# parse unit and take its two extra repairs.
HOLD_BUFFER_PERCENT_ndp_regs = 30
HOLD_BUFFER_PERCENT_ndp_act  = 30
HOLD_BUFFER_PERCENT_ndp_pbuf = 30
HOLD_BUFFER_PERCENT_ndp_scan = 30
HOLD_BUFFER_PERCENT_ndp_disp = 30
HOLD_BUFFER_PERCENT_ndp_flow = 30
ROUTED_REPAIR_ndp_regs = 1
ROUTED_REPAIR_ndp_act  = 1
ROUTED_REPAIR_ndp_pbuf = 1
ROUTED_REPAIR_ndp_scan = 1
ROUTED_REPAIR_ndp_disp = 1
ROUTED_REPAIR_ndp_flow = 1

# The parse unit's hold repair inside the global-route step stops at its cap
# of 20 % of the cells. A second pass after that step takes the rest under a
# cap of its own, in percent of the cells.
HOLD_BUFFER_PERCENT_ndp_parse = 30

# Most of the arbiter's registers face a port, and every port bit needs its
# own hold buffers against the virtual clock's latency range.
HOLD_BUFFER_PERCENT_ndp_axi_arb = 60

# A few of its hold ends lose up to 33 ps from the global-route estimate to
# extraction, so timing is repaired once more on the extracted routes.
ROUTED_REPAIR_ndp_parse = 1
ROUTED_REPAIR_ndp_axi_arb = 1

ifneq ($(HOLD_BUFFER_PERCENT_$(UNIT)),)
export HOLD_BUFFER_PERCENT   = $(HOLD_BUFFER_PERCENT_$(UNIT))
export POST_GLOBAL_ROUTE_TCL = $(SYN_HOME)/hold_repair.tcl
endif

# The route step drops the margin variables of the earlier steps, so its hook
# reads copies of them.
ifeq ($(ROUTED_REPAIR_$(UNIT)),1)
export POST_DETAIL_ROUTE_TCL = $(SYN_HOME)/../tools/routed_repair.tcl
export ROUTED_HOLD_MARGIN    = $(HOLD_SLACK_MARGIN)
export ROUTED_SETUP_MARGIN   = $(SETUP_SLACK_MARGIN)
endif

# The reset input is timed from the clock tree on.
export PRE_CTS_TCL = $(SYN_HOME)/reset_timing.tcl
