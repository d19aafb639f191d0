# Place-and-route settings for the stock flow on ASAP7

export DESIGN_NAME = pgw_top
export DESIGN_NICKNAME = pgw_top
export PLATFORM = asap7

export VERILOG_INCLUDE_DIRS = $(PGW_ROOT)/rtl/include
export VERILOG_FILES = $(PGW_RTL_FILES)
export SDC_FILE = $(PGW_ROOT)/syn/constraints.sdc

# Results store and eye map macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
