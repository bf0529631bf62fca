# Layout of one unit: make pnr UNIT=<module> [PNR_PARAMS="NAME VALUE ..."] [PNR_UTIL=<percent>]
export CHN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES      = $(addprefix $(CHN_ROOT)/,$(shell cat $(CHN_ROOT)/rtl/chn_acl.f))
export SDC_FILE           = $(CHN_ROOT)/syn/chn_acl.sdc
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# REGISTER-FILE MACRO
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = $(or $(PNR_UTIL),50)
export PLACE_DENSITY    = $(or $(PNR_DENSITY),0.60)

export NUM_CORES := $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))

# CLOCK TREE
# In the tuple table the dummy loads that balance the macro tree against the register tree
# found no legal site between the macro halos, so there the trees are balanced by buffers only.
ifeq ($(UNIT),chn_tuple_table)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
endif

# TUPLE TABLE MACROS
# Left free, the macro placer lines the 44 macros up along the die edges, and the port buffers
# then find no site beside their pins. The macros are fenced into the middle of the 229 um die
# that 28% utilization gives, which leaves a 20 um ring for the port buffers. They are spaced
# 8 um apart with only 1 um of blockage, so the macro clock tree's leaf buffers find sites in
# the channels between them. The fence also holds the logic that the macro placer clusters
# with the macros, so it cannot be smaller.
ifeq ($(UNIT),chn_tuple_table)
export CORE_UTILIZATION = 28
export MACRO_PLACE_HALO = 4 4
export MACRO_BLOCKAGE_HALO = 1
export RTLMP_FENCE_LX = 20
export RTLMP_FENCE_LY = 20
export RTLMP_FENCE_UX = 209
export RTLMP_FENCE_UY = 209
endif
