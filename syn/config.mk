# OpenROAD-flow-scripts settings for the layouts of both builds.
# LAYOUT_BUILD picks the build (tx or rx); the netlist comes in as SYNTH_NETLIST_FILES.

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LAYOUT_BUILD ?= tx

export PLATFORM = asap7
export DESIGN_NICKNAME = $(LAYOUT_BUILD)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)/constraints.sdc

ifeq ($(LAYOUT_BUILD),tx)
export DESIGN_NAME = ksc_tx_top
export CORE_UTILIZATION = 45
else
# The receive build is laid out at NUM_LINKS = NUM_PORTS = 2
export DESIGN_NAME = ksc_rx_top
export CORE_UTILIZATION = 40
# The stage reports of the metrics pass take long at this size
export SKIP_REPORT_METRICS = 1
endif
export PLACE_DENSITY = 0.60

# Corners
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register files
# The fakeregfile_64x64 macro has LEF and timing views only, so its cells are
# allowed to stay empty in the GDS.
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The synchronized reset is timed once placement has buffered it
export PRE_CTS_TCL = $(SYN_DIR)/time_resets.tcl
