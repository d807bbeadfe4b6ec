# ----------------------------------------------------------------------------
# config.mk : OpenROAD flow settings for one unit of the element
# ----------------------------------------------------------------------------

export PLATFORM      = asap7
export DESIGN_NAME   = $(UNIT)
export VERILOG_FILES = $(WORK_HOME)/unit.v
export SDC_FILE      = $(dir $(DESIGN_CONFIG))pnr.sdc

# Corners
# Synthesis and repair see the slow corner, and signoff reads both.
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
MACROS                  = fakeram7_256x256 fakeregfile_32x46 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS  = $(MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export MACRO_PLACE_HALO = 14 14
export GDS_ALLOW_EMPTY  = fake.*

# Synthesis
# Adders are left to ABC, because hold repair fails on the half-adder cell
# (ODB-1200 on its second output, HAxp5 pin SN).
export ADDER_MAP_FILE =

# Floorplan
# Every macro keeps a 14 um halo, so the rows beside it are wide enough for
# taps, and the halos of the receive port's six small macros and of the
# calendar's eight large ones do not fit in the core that 40 % gives.
export CORE_UTILIZATION       ?= 40
ifeq ($(UNIT),eo_rx_port)
export CORE_UTILIZATION        = 10
endif
ifeq ($(UNIT),eo_calendar_store)
export CORE_UTILIZATION        = 30
endif
export CORE_ASPECT_RATIO       = 1
export CORE_MARGIN             = 2
export PLACE_DENSITY_LB_ADDON  = 0.10

# Hold repair
# The flow repairs hold at the slow corner alone, where cells are about
# twice as slow as at the fast one, so every unit's repair aims 40 ps above
# zero to keep the fast corner clean. The outputs to other units must hold
# 30 ps after the edge (pnr.sdc), and a path from a unit input straight to an
# output has no flop to give it that delay.
export HOLD_SLACK_MARGIN      ?= 40

# The calendar store's write pins are fed from its inputs through one
# multiplexer, and the macro clock arrives 135 ps after the reference flop at
# the fast corner, so its repair aims 60 ps above zero, which the slow
# corner's setup slack of over 800 ps affords.
ifeq ($(UNIT),eo_calendar_store)
export HOLD_SLACK_MARGIN       = 60
endif

# The receive port, the transmit port and the crossbar take hundreds of data
# inputs at a 0 ps minimum, and a 40 ps aim makes their repair run out of its
# buffer allowance (RSZ-0060, about a fifth of the cells) before it is done.
# Their repair aims 20 ps above zero.
ifneq ($(filter $(UNIT),eo_rx_port eo_tx_port eo_crossbar),)
export HOLD_SLACK_MARGIN       = 20
endif

export NUM_CORES ?= $(shell nproc)
