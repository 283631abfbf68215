# Layout settings of the large build for the OpenROAD flow scripts on ASAP7.

export DESIGN_NAME     = ndp_top
export DESIGN_NICKNAME = ndp_top
export PLATFORM        = asap7

export SDC_FILE            = $(realpath $(dir $(lastword $(MAKEFILE_LIST))))/ndp_top.sdc
export SYNTH_NETLIST_FILES = $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../build/synth)/ndp_top.v

# RAM MACROS
MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 \
         fakeram_32x46 fakeram_512x8 \
         fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
