# Layout of one unit on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Netlist of synthesis and the shared constraints
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Macros found in the netlist, with the platform's views
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = $(PNR_ASPECT)
export CORE_MARGIN = 2
export PLACE_DENSITY = $(PNR_DENSITY)

# Time the reset once placement has buffered it, and read the figures at the end
export PRE_CTS_TCL = $(PNR_HOME)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/figures.tcl
