# OpenROAD-flow-scripts configuration of Lehira-DMC on ASAP7.
# Used by `make synth`, `make synth-unit` and `make pnr`.
#
# LH_BUILD is the one variable that chooses the design and the build:
#   full     lh_top, two subchannels, two ranks, 8 bank groups (default)
#   reduced  lh_top with LH_REDUCED: one subchannel, one rank, 2 bank groups
LH_BUILD ?= full

LH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

ifeq ($(filter full reduced,$(LH_BUILD)),)
$(error LH_BUILD must be full or reduced, not '$(LH_BUILD)')
endif

# one unit (LH_UNIT) at its full size or at the reduced size of syn/sizes.mk
include $(LH_ROOT)/syn/sizes.mk
LH_UNIT_SIZE ?= full
ifeq ($(filter full reduced,$(LH_UNIT_SIZE)),)
$(error LH_UNIT_SIZE must be full or reduced, not '$(LH_UNIT_SIZE)')
endif
ifeq ($(LH_UNIT_SIZE),reduced)
ifeq ($(filter $(LH_UNIT),$(LH_REDUCED_UNITS)),)
$(error no reduced size of unit '$(LH_UNIT)' in syn/sizes.mk)
endif
LH_SIZE_DEFINES = $(LH_REDUCED_DEFINES_$(LH_UNIT))
endif

export PLATFORM         = asap7
export DESIGN_NAME      = lh_top
export DESIGN_NICKNAME  = lehira_$(LH_BUILD)

# the file list is rtl/lh_top.f, so new units need no change here
export VERILOG_FILES        = $(addprefix $(LH_ROOT)/,$(shell grep -v '^\#' $(LH_ROOT)/rtl/lh_top.f))
export VERILOG_INCLUDE_DIRS = $(LH_ROOT)/rtl
export VERILOG_DEFINES      = -DLH_ASAP7_RAM $(if $(filter reduced,$(LH_BUILD)),-DLH_REDUCED) $(LH_SIZE_DEFINES)
export SDC_FILE             = $(LH_ROOT)/syn/lehira.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     =

# read_slang makes every unpacked array a memory with one write port per
# unrolled assignment (2,944 in each lh_mit, 1,024 in each lh_sched_rq), and
# Yosys then spends minutes per unit in its memory passes. The RAMs are
# instances of lh_ram_1r1w, so nothing else is meant to be a memory.
export SYNTH_SLANG_ARGS = --no-implicit-memories

# the speed script runs ABC's choice computation six times (&dch, &synch2) on
# each kept module, which took more than 20 minutes on the 74,490 gates of
# lh_bank alone, so the single-pass area script is used
export ABC_AREA ?= 1

# lh_ram_1r1w's ASAP7 build places RAMs over 4,096 bits in fakeregfile tiles
# (1R1W with a bit write mask), which are macros here
LH_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach m,$(LH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(LH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO ?= 2 2

# slow corner first: timing reports use it
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export NUM_CORES ?= 2
export TMPDIR    ?= /tmp

# layout (make pnr, reduced build)
# The hold buffers of lh_phy's 642 PHY inputs (about 8,200 at the slow corner)
# sit next to its pins, and at 40% the global router found that edge
# congested, so lh_phy gets a larger die.
# The stock ASAP7 routing script takes 25% off every layer's capacity, and with
# those buffers global routing still overflowed at a utilization of 25%, so
# lh_phy keeps 95% of each layer.
ifeq ($(DESIGN_NAME),lh_phy)
export CORE_UTILIZATION ?= 25
export FASTROUTE_TCL ?= $(LH_ROOT)/syn/fastroute_lh_phy.tcl
endif
# lh_rh's 22 RAM tiles fill 60% of a die at 40%, and clock-tree placement
# found no legal site for a leaf buffer between them, so lh_rh gets a larger die
ifeq ($(DESIGN_NAME),lh_rh)
export CORE_UTILIZATION ?= 30
# hold repair aims 40 ps above zero: with 10 ps the fast corner ended at
# -10.8 ps after detailed routing, where the repair only saw the estimate
# of global routing
export HOLD_SLACK_MARGIN ?= 40
endif
# lh_scrub's 2,190 pins (two lines and the open row of every bank) need a die
# perimeter of 210 um, and at 40% the die has 171 um
ifeq ($(DESIGN_NAME),lh_scrub)
export CORE_UTILIZATION ?= 20
endif
# At 40% global routing ended with overflow, in lh_axi between the write data
# tiles and the AXI pins, where its hold buffers also sit, and in lh_sched
# next to the write queue's data tiles, where the four ports' write data meet.
# At 30% with halos of 2 um a flop of lh_axi was left with no legal site
# between tiles and lh_sched still overflowed, so both keep 5 um around each
# tile for cells and wires.
ifneq ($(filter lh_axi lh_sched,$(DESIGN_NAME)),)
export CORE_UTILIZATION ?= 30
export MACRO_PLACE_HALO = 5 5
endif
# Shells: lh_subch and lh_top with the units that have a layout of their own
# cut out. Every pin of such a unit is a port of the shell, 23,073 ports in
# lh_subch_shell and 35,853 in lh_top_shell, so the die is sized for the pins
# and they are placed one track apart.
LH_SHELL_UNITS_lh_subch_shell = lh_bank lh_ref lh_sched lh_rh lh_mit lh_phy lh_ecc lh_scrub lh_pm
LH_SHELL_UNITS_lh_top_shell   = lh_axi lh_csr lh_map lh_subch
ifneq ($(LH_SHELL_UNITS_$(LH_UNIT)),)
export LH_SHELL_UNITS     = $(LH_SHELL_UNITS_$(LH_UNIT))
export LH_UNIT_SDC        = $(LH_ROOT)/syn/unit.sdc
export SYNTH_BLACKBOXES   = $(LH_SHELL_UNITS)
# keep_hierarchy stops at a blackbox, which has no cost
export SYNTH_HIERARCHICAL = 0
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION   =
endif
ifeq ($(LH_UNIT),lh_subch_shell)
export DIE_AREA  = 0 0 330 330
export CORE_AREA = 1.08 1.08 328.92 328.92
endif
ifeq ($(LH_UNIT),lh_top_shell)
export DIE_AREA  = 0 0 520 520
export CORE_AREA = 1.08 1.08 518.92 518.92
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# hold repair of the block-boundary inputs, see syn/pnr_hold.tcl
export LH_MAX_BUFFER_PERCENT ?= 100
export HOLD_SLACK_MARGIN     ?= 10
export PRE_CTS_TCL           = $(LH_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(LH_ROOT)/syn/pnr_hold.tcl
