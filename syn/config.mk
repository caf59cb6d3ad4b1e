# Borax-CP on ASAP7 for the OpenROAD flow

export BX_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BX_ROOT := $(patsubst %/,%,$(dir $(BX_SYN_DIR)))
BX_RTL := $(BX_ROOT)/rtl

export PLATFORM = asap7

# Pick bx_top or a unit, and a build of bx_pkg
export DESIGN_NAME ?= bx_top
export BX_CFG ?= DEFAULT
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_$(shell echo $(BX_CFG) | tr A-Z a-z)
export WORK_HOME ?= $(BX_ROOT)/build/syn

# Sources
# Packages and common cells come from the .f lists, and submodules missing from them are found by name in rtl/.
bx_read_list = $(addprefix $(BX_ROOT)/,$(shell grep -v '^\s*\(#\|//\|$$\)' $(1)))
BX_PACKAGES := $(BX_RTL)/bx_pkg.sv $(filter-out $(BX_RTL)/bx_pkg.sv,$(sort $(wildcard $(BX_RTL)/*_pkg.sv)))
ifeq ($(DESIGN_NAME),bx_top)
  BX_SOURCES := $(call bx_read_list,$(BX_RTL)/bx_top.f)
else
  BX_SOURCES := $(call bx_read_list,$(BX_RTL)/bx_common.f) \
                $(filter-out %_pkg.sv,$(wildcard $(BX_RTL)/$(DESIGN_NAME).sv $(BX_RTL)/$(DESIGN_NAME)_*.sv))
endif
export VERILOG_FILES = $(BX_PACKAGES) $(filter-out $(BX_PACKAGES),$(BX_SOURCES))
export VERILOG_DEFINES = -D BX_FAKERAM
export VERILOG_TOP_PARAMS = CFG bx_pkg::BX_CFG_$(BX_CFG)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -y $(BX_RTL) -y $(BX_RTL)/common --libext .sv
export SYNTH_ARGS = -noabc
# Keep the hierarchy of bx_top through synthesis, so that ABC maps each unit instance on its own and not one flat
# netlist of millions of cells
export SYNTH_HIERARCHICAL ?= $(if $(filter bx_top,$(DESIGN_NAME)),1,0)
export ADDER_MAP_FILE :=
export SDC_FILE = $(BX_SYN_DIR)/constraint.sdc

# Memory macros the RAM wrappers tile
BX_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(BX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
# Signoff is at the slow corner, and hold is checked at the fast one too.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT ?= 100

# Time the reset's recovery and removal checks from clock tree synthesis on, once repair_design has buffered it
export PRE_CTS_TCL = $(BX_SYN_DIR)/reset_timing.tcl

# Time the ports from the unit's own clock tree, then repair setup and hold
# The flow's repair after clock tree synthesis would run on ports with no insertion delay, so the hook runs it instead.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(BX_SYN_DIR)/clock_latency.tcl

# Repair to 20 ps past zero slack
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20

# Repair hold into macro inputs against 40 ps of clock uncertainty in place of 20 ps
# The last repair runs on global route parasitics, and extraction after detailed routing took 10 to 30 ps of BC hold
# slack from the macro inputs of bx_delay, against at most 14 ps at flops, because the clock latency of the flops fell
# by more than that of the macros. clock_latency.tcl sets this on the macro clock pins and layout_report.tcl removes it.
export MACRO_HOLD_UNCERTAINTY = 40

# bx_calib
# Place the table macros and the ports by hand. Left to the placers, the macros were spread over the die, the response
# flops followed their ports into the macro field, and clock tree buffers landed on macros and were legalized up to
# 160 um away, which gave 600 ps of skew between neighbouring flops.
# Split the macros into two halves whose pins face a logic strip in the middle, with the ports at the ends of the strip.
# With every macro left of the logic, a net crossed up to seven macros on M6, the one horizontal layer free above them,
# the channels in front of the pins were 5.7 um wide, and detailed routing stopped at 1,043 violations after global
# routing had passed.
# Size the die by hand to the two halves and a strip of about 80 um between them.
# Spread the logic over the strip to leave room for the macro nets that meet there.
# Cluster macro clock pins only within 40 um, because the default diameter of 333 um lets one leaf buffer drive macros
# on opposite sides of the die.
ifeq ($(DESIGN_NAME),bx_calib)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 320.76 372.6
  export CORE_AREA = 1.08 1.08 319.68 371.52
  export PLACE_DENSITY = 0.35
  export IO_CONSTRAINTS = $(BX_SYN_DIR)/calib_pins.tcl
  export MACRO_PLACEMENT_TCL = $(BX_SYN_DIR)/calib_macros.tcl
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_max_diameter 40
endif

# bx_lor
# Keep wider channels between the table macros. At the default halo the macro placer left a channel of 0.9 um on M2
# beside a table macro, narrower than the power grid can repair.
ifeq ($(DESIGN_NAME),bx_lor)
  export MACRO_PLACE_HALO = 4 4
endif

# bx_stats
# Give the counter bank macros room. At the default utilization and halo, global placement stopped at a routing
# congestion of 1.16 and detailed placement could not legalize a repair buffer.
# Widen the channels in front of the macro pins to 20 um. Each fakeram7_256x256 brings 523 signal pins out on one
# 84 um edge, and with 4 um halos the placer put macros 8 um apart, in places pin edge to pin edge, so global placement
# saw a routing congestion of 1.73 on the larger die.
ifeq ($(DESIGN_NAME),bx_stats)
  export CORE_UTILIZATION = 25
  export MACRO_PLACE_HALO = 10 10
endif

# bx_ctrl
# Size the die by its ports. The 4-link build has 5,652 ports (the settings to every unit and the counters from them),
# and at the default utilization its 291 um perimeter holds only 2,972 pin positions.
ifeq ($(DESIGN_NAME),bx_ctrl)
  export CORE_UTILIZATION = 8
endif

# bx_top
# Give the 136 macros of the 4-link build the platform's 10 um halos, as bx_stats needs for its counter bank macros,
# and lower the utilization so that the macros and their halos fill about two thirds of the core.
# Skip the timing repair of the floorplan step. Unplaced, each reset copy drives up to 1,806 pins with no buffer and
# 29,468 endpoints fail, which sizing alone cannot fix, while repair_design buffers these nets after placement.
# Place each lane's bx_calib table as the unit layout does, with lanes 0 to 2 along the bottom edge and lane 3 above
# lane 1, because the macro placer spreads the tables over the die and lengthens the path from the lane floor to the
# table enables. Bring timebase_i in at the foot of the lane 1 logic strip. Each time base bit reaches every lane
# through a chain of placement buffers, and the bx_reorder budget leaves that wire no room.
ifeq ($(DESIGN_NAME),bx_top)
  export CORE_UTILIZATION = 30
  export MACRO_PLACE_HALO = 10 10
  export REMOVE_ABC_BUFFERS = 1
  export IO_CONSTRAINTS = $(BX_SYN_DIR)/top_pins.tcl
  export MACRO_PLACEMENT_TCL = $(BX_SYN_DIR)/top_macros.tcl
endif

export NUM_CORES ?= $(shell nproc)
