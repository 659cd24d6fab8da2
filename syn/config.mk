# Pumlumon-DCLS layout settings

# The caller names the build and the synthesized netlist of that build.
PML_BUILD ?= small
PML_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = pml_top_$(PML_BUILD)
export DESIGN_NICKNAME = pml_$(PML_BUILD)
export SYNTH_NETLIST_FILES = $(PML_NETLIST)
export SDC_FILE = $(PML_SYN_DIR)/pml_core.sdc

# Slow and fast corners
# Steps that read one corner only take the slow one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20
