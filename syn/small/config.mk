# Layout of the small build

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = pgw_top
export DESIGN_NICKNAME = pgw_small
export PLATFORM = asap7

# Netlist from synthesis
export SYNTH_NETLIST_FILES ?= $(SYN_DIR)/../build/synth/small/pgw_top.v
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# Eye map and results store macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

include $(SYN_DIR)/layout.mk
