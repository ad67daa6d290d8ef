# layout settings shared by every unit of the layout build
export PLATFORM = asap7

# unit and netlist from pnr.mk
export DESIGN_NAME ?= frs_regs
export SYNTH_NETLIST_FILES ?= $(PNR_NETLIST)
export SDC_FILE ?= $(PNR_SDC)

# register file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_pins.tcl

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20

# repair
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT = 100
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))cts_hold.tcl

export NUM_CORES ?= $(shell nproc)
