# One unit of the vector unit, placed and routed alone at the slow and fast corners.
export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(BV_ROOT)/build/pnr/$(UNIT)/synth/$(UNIT).v
export SDC_FILE = $(BV_ROOT)/syn/pnr/bv_unit.sdc

# Register-file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_64x64.lib \
                         $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
# Each macro has its 210 pins on one 33.6 um edge. With halos of 2 and 4 um the
# router left 300 to 700 spacing faults in the channels beside these edges.
export MACRO_PLACE_HALO = 10 10
export PRE_GLOBAL_ROUTE_TCL = $(BV_ROOT)/syn/pnr/macro_keepout.tcl

# Corners
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Slack at the fast corner after the router
export HOLD_SLACK_MARGIN = 10
export POST_CTS_TCL = $(BV_ROOT)/syn/pnr/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(BV_ROOT)/syn/pnr/signoff.tcl
