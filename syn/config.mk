# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

WZ_BUILD ?= layout

export DESIGN_NAME       = wz_top
export DESIGN_NICKNAME   = wz_top_$(WZ_BUILD)
export PLATFORM          = asap7

export VERILOG_FILES     = $(addprefix $(WZ_ROOT)/,$(shell $(WZ_ROOT)/syn/flatten_filelist.sh rtl/wz_top.f))
export VERILOG_DEFINES   = -DWZ_ASAP7_MACROS
export SDC_FILE          = $(WZ_ROOT)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS        = -noabc

ifeq ($(WZ_BUILD),layout)
export VERILOG_TOP_PARAMS = MSAA_MAX 8 QUADS_IN_FLIGHT 64 DCACHE_KB 16 HIZ_ENTRIES 1024
else
export VERILOG_TOP_PARAMS = MSAA_MAX 8 QUADS_IN_FLIGHT 512 DCACHE_KB 64 HIZ_ENTRIES 4096
endif

FAKERAMS = fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_2048x39 fakeram7_128x64
export ADDITIONAL_LEFS   = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS   = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
export ADDER_MAP_FILE   :=

export CORE_UTILIZATION  = 35
export PLACE_DENSITY     = 0.55
export TNS_END_PERCENT   = 100
