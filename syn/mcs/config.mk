# Scheduler layout settings for OpenROAD-flow-scripts (ASAP7)
# The flow takes the netlist of make synth-mcs, so run that first.

CPT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

# The Makefile passes the synthesis folder of its own build
CPT_MCS_SYNTH_OUT ?= $(CPT_ROOT)/build/synth_mcs

export PLATFORM         = asap7
export DESIGN_NAME      = cpt_mcs_top
export DESIGN_NICKNAME  = cpt_mcs_top

export SYNTH_NETLIST_FILES = $(CPT_MCS_SYNTH_OUT)/cpt_mcs_top.v
export SDC_FILE            = $(CPT_ROOT)/syn/mcs/cpt_mcs_top.sdc

# Response array, six macros across the data width
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*

# Setup at the slow corner, hold at the fast one
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Time data pins only until the reset nets are buffered
export PRE_FLOORPLAN_TCL  = $(CPT_ROOT)/syn/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(CPT_ROOT)/syn/floorplan_post.tcl
