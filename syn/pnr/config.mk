# Layout settings for one unit or build on ASAP7
export PLATFORM = asap7
export DESIGN_NAME ?= $(PNR_TOP)
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export VERILOG_FILES ?= $(PNR_NETLIST)
export SDC_FILE ?= $(PNR_SDC)

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM macros of the RAM wrapper
# The fakeram Liberty files are in nanoseconds, so they come after the cells.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
	$(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100
# Hold is repaired to 60 ps before detailed routing, because detailed routes
# can take some 50 ps of hold off an output at BC against the global route
# estimate.
export HOLD_SLACK_MARGIN ?= 60
export SETUP_SLACK_MARGIN ?= 0

export NUM_CORES ?= $(shell nproc)

# Scratchpad
# Every bank takes data from all write ports and sends data to all read ports,
# so that crossbar runs along and across the macro columns. Over a macro only
# M5 to M7 are free, and M6 alone runs across the columns, so square cores of
# 45% and 30% overflow there. spm gets a core twice as tall as wide,
# which stacks the 36 macros in four columns instead of six, and M8 for
# signals, which the power grid leaves free. With M9 as well the router leaves
# minimum step faults at short M8 jogs between M7 and M9, so M9 stays unused.
# The cells fill only 7% of the room that the macros leave, and at the usual
# placement density they crowd into the middle channel, where the routes to
# the macro pins overflow, so they are spread at a density of 0.2. Hold is
# repaired to 20 ps here, because the 60 ps margin puts some 25,000 buffers
# into the channels. The kit lets the router jog across M8, where the
# via from M7 then leaves minimum step faults, so M8 is held to right-way wires
# on its tracks before detailed routing, as M2 to M7 are in the kit.
ifeq ($(PNR_TOP),czn_spm)
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 2
export PLACE_DENSITY = 0.20
export MAX_ROUTING_LAYER = M8
export LAYER_PARASITICS_FILE = $(dir $(DESIGN_CONFIG))layer_rc.tcl
export HOLD_SLACK_MARGIN = 20
export PRE_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))route_rules.tcl
endif

# DMA
# Each engine's transposer has four fakeram7_64x256 macros. Stacked to the
# shared core height they form a column of five and one of three, so one store
# macro sits among the load's and the wall of macros leaves a gap of 20 um at
# the bottom. Global routing then ends some 12,700 tracks over, most of it in
# the load channel at the macro pins and in that gap. dma therefore gets one
# column per engine, with room above and below each, a core of 40% and a
# placement density of 0.45 to spread the load engine's cells.
ifeq ($(PNR_TOP),czn_dma)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.45
export MACRO_COLUMN_LIMIT = 4
endif

# Vector unit
# The program memory is the one macro, so the macro script puts it alone in the
# middle of the core and no column limit is needed. Its 256 read and 256 write
# data pins all sit on its left edge, and the unit holds about twice the cells
# of dpe, so vpu is spread like dma, with a core of 40% and a placement density
# of 0.45, to keep room for the routes into that edge. The shared settings were
# not tried on vpu.
ifeq ($(PNR_TOP),czn_vpu)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.45
endif
