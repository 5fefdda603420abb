# Layout of one unit on ASAP7, for example make pnr-unit UNIT=chr_rop

UNIT ?= chr_dispatch
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES = $(sort $(wildcard $(SYN_DIR)../rtl/*.sv $(SYN_DIR)../rtl/common/*.sv))
export SDC_FILE      = $(SYN_DIR)chr_unit.sdc

# CORNERS
export CORNER  = WC
export CORNERS = WC BC

# RAM MACROS
RAM_NAMES = $(basename $(notdir $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef \
                                          $(PLATFORM_DIR)/lef/fakeregfile_*.lef)))

# The platform's fakeregfile_128x64 draws its M4 supply straps 0.024 um from its signal pins,
# where M4 wants 0.072 um beside a wide shape, so each wire that lands on a pin next to a strap
# broke that rule. The layout reads a copy with the straps pulled back as in the other register
# files, written into the run folder.
RAM_LEF_DIR   = $(or $(WORK_HOME),.)/ram_lef
RAM_LEF_FIXED = fakeregfile_128x64
# PLATFORM_DIR is not yet set while this file is read.
$(foreach ram,$(RAM_LEF_FIXED),$(if $(shell python3 $(SYN_DIR)pnr_ram_lef.py \
  $(FLOW_HOME)/platforms/$(PLATFORM)/lef/$(ram).lef $(RAM_LEF_DIR)/$(ram).lef && echo ok),, \
  $(error $(ram): no LEF copy)))
export ADDITIONAL_LEFS = $(foreach ram,$(RAM_NAMES),$(if $(filter $(ram),$(RAM_LEF_FIXED)), \
                           $(RAM_LEF_DIR)/$(ram).lef,$(PLATFORM_DIR)/lef/$(ram).lef))
export ADDITIONAL_LIBS = $(foreach ram,$(RAM_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2

# The macro placer puts chr_tile_buf's RAMs in rows along the top and bottom of the core, under
# the pins of its read and write data. The hold buffers of those port paths then crowd the strip
# between the rows and the pins, where global routing overflowed, at 20 um from the core edge as
# well as at the edge itself. The unit's RAMs are kept 40 um inside the core
# (syn/pnr_macro_fence.tcl), and its core, density and padding are those of chr_order below.
MACRO_FENCE_INSET_chr_tile_buf = 40
export MACRO_FENCE_INSET ?= $(MACRO_FENCE_INSET_$(UNIT))

# FLOORPLAN AND PLACEMENT
# chr_order takes its return channel at the block's port budget, which draws the return tag's
# decode and the scoreboard writes behind it toward those pins. The unit gets a larger core, a
# lower placement density and a free site on each side of a cell for pin access.
CORE_UTILIZATION_chr_order = 35
PLACE_DENSITY_chr_order    = 0.50
CELL_PAD_chr_order         = 1
CORE_UTILIZATION_chr_tile_buf = 35
PLACE_DENSITY_chr_tile_buf    = 0.50
CELL_PAD_chr_tile_buf         = 1

export CORE_UTILIZATION  ?= $(or $(CORE_UTILIZATION_$(UNIT)),45)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= $(or $(PLACE_DENSITY_$(UNIT)),0.60)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= $(or $(CELL_PAD_$(UNIT)),0)

# TIMING REPAIR
# Hold is repaired to 20 ps past the SDC's own hold margin. With no margin, chr_zs ended
# 3.3 ps short at the fast corner once the routed wires replaced the estimates.
export HOLD_SLACK_MARGIN ?= 20

# Units have thousands of port bits, so pins take every track of two layers each way.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# HOOKS
export PRE_MACRO_PLACE_TCL   = $(SYN_DIR)pnr_macro_fence.tcl
# The reset is timed from the clock tree on, once placement has buffered it.
export PRE_CTS_TCL           = $(SYN_DIR)pnr_reset.tcl
export POST_CTS_TCL          = $(SYN_DIR)pnr_hold.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)pnr_report.tcl
