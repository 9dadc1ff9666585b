export PLATFORM    = asap7
export DESIGN_NAME = $(TBA_UNIT)
export DESIGN_NICKNAME = $(TBA_UNIT)

TBA_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# NETLIST AND CONSTRAINTS
export SYNTH_NETLIST_FILES = $(TBA_NETLIST)
export VERILOG_FILES       = $(TBA_NETLIST)
export SDC_FILE            = $(TBA_SYN_DIR)tba.sdc

# CORNERS
# The slow corner sets the libraries of the single-corner steps; both corners
# are timed and repaired.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The fakeram models have one timing view, used at both corners.
TBA_MACROS = fakeram7_256x32 fakeram7_64x256 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(TBA_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TBA_MACROS),$(LIB_DIR)/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN
# Units whose configuration and sample ports carry thousands of bits get a
# fixed die larger than their logic, so that every pin finds a track on the
# edge at the pin pitch of M4 and M5.
TBA_WIDE_PORT_UNITS = tba_regs tba_timer tba_dac tba_cpw tba_mix tba_cfr
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.60

ifneq ($(filter $(TBA_UNIT),$(TBA_WIDE_PORT_UNITS)),)
TBA_DIE_SIZE  = $(if $(filter tba_cfr,$(TBA_UNIT)),190,160)
TBA_CORE_SIZE = $(if $(filter tba_cfr,$(TBA_UNIT)),188,158)
export DIE_AREA  = 0 0 $(TBA_DIE_SIZE) $(TBA_DIE_SIZE)
export CORE_AREA = 2 2 $(TBA_CORE_SIZE) $(TBA_CORE_SIZE)
else
export CORE_UTILIZATION ?= 40
endif

# TIMING REPAIR
export TNS_END_PERCENT = 100

# Hold is repaired with a margin before routing, so that the small changes
# of detailed routing and extraction leave no hold path negative at the fast
# corner.
export HOLD_SLACK_MARGIN = 10

# Hold repair after the clock tree and after global routing may add as many
# buffers as the unit has cells. Inputs are held against the whole clock
# tree, and registers that follow one another directly miss at the fast
# corner, so most units need more than the default limit of 20 %. Stopping
# there leaves hold negative, or mended later at the expense of setup.
export TBA_HOLD_BUFFER_PERCENT = 100
export PRE_CTS_TCL             = $(TBA_SYN_DIR)hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL    = $(TBA_SYN_DIR)hold_buffers.tcl
