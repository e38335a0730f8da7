# Layout of one unit of Ardara-DDRC on ASAP7

# Unit module and the synthesized netlist, set by the Makefile's pnr target
export PLATFORM = asap7
UNIT_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export DESIGN_NAME ?= ard_ref
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(UNIT_NETLIST)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(UNIT_CONFIG_DIR)ard_unit.sdc

# Slow and fast corners, with the register-file macro in both
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
ifeq ($(DESIGN_NAME),ard_sch_col)
# Spread the column picker and the line request unit of the queues, because their pins (7,332 and
# about 3,600) do not fit around the die of a 45% core
export CORE_UTILIZATION ?= 24
else ifeq ($(DESIGN_NAME),ard_txq_ecc)
export CORE_UTILIZATION ?= 35
else ifneq ($(filter $(DESIGN_NAME),ard_axi_wbuf ard_axi_rbuf),)
# Give the register-file macros of the AXI buffers room and keep cell rows back from their M4 pins
export CORE_UTILIZATION ?= 30
export MACRO_PLACE_HALO = 10 10
export MACRO_ROWS_HALO_X = 4

# Keep M5 off the macro pin columns, so the pins are reached along M4 from outside the macro
export POST_PDN_TCL = $(UNIT_CONFIG_DIR)macro_pin_access.tcl
else ifeq ($(DESIGN_NAME),ard_ecc_cache)
# Put the pins of the ECC cache's own logic on two layers each way and spread its cells, because the
# stored lines that it reads from its submodules give it about 10,800 pins for 14,500 cells
export CORE_UTILIZATION ?= 20
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
ifeq ($(DESIGN_NAME),ard_txq)
# Size the die of the queue's own logic by its 877 pins. A die sized from its 296 cells is overfilled
# once placement buffers every port.
export DIE_AREA = 0 0 30 30
export CORE_AREA = 2 2 28 28
else ifeq ($(DESIGN_NAME),ard_rst_sync)
# Give the reset synchronizer a fixed 20 um die, because its few cells leave no room for the
# power straps
export DIE_AREA = 0 0 20 20
export CORE_AREA = 2 2 18 18
else
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY ?= 0.60

# Put pins on every track, because a unit cut from the top has many pins for its area (the address
# map has 1,212 on a die sized for 1,000 cells)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export MACRO_PLACE_HALO ?= 2 2

# Timing repair
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
