# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

WZ_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))..)

# Build selection: default (full size) or layout, and the top (wz_top or one unit)
WZ_BUILD     ?= default
WZ_TOP       ?= wz_top
WZ_FILELISTS ?= rtl/wz_top.f

WZ_SOURCES := $(shell $(WZ_ROOT)/syn/flatten_filelist.sh $(WZ_FILELISTS))
ifneq ($(.SHELLSTATUS),0)
$(error file list $(WZ_FILELISTS) does not expand)
endif

# =============================================================================
# Design
# =============================================================================

export PLATFORM           = asap7
export DESIGN_NAME        = $(WZ_TOP)
export DESIGN_NICKNAME    = $(WZ_TOP)
export FLOW_VARIANT       = $(WZ_BUILD)
export VERILOG_FILES      = $(WZ_SOURCES)
export VERILOG_DEFINES    = -DWZ_ASAP7_MACROS
export SDC_FILE           = $(WZ_ROOT)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# The per-entry update loops of the larger tables exceed the frontend's default of 4,000 iterations
export SYNTH_SLANG_ARGS   = --unroll-limit=100000

# Unit boundaries are kept so that area and paths can be told apart by unit. The
# frontend names every module instance as module$path, so the kept names carry the path.
WZ_UNITS = wz_control wz_tile_front wz_hiz wz_depth_cache wz_quad_split wz_sample_interp \
           wz_early_test wz_order_tracker wz_late_test wz_tile_table wz_mem_if

ifeq ($(WZ_TOP),wz_top)
export SYNTH_KEEP_MODULES = $(foreach u,$(WZ_UNITS),$(u)$$wz_top.$(patsubst wz_%,u_%,$(u)))
endif

# Build parameters: MSAA_MAX QUADS_IN_FLIGHT DCACHE_KB HIZ_ENTRIES (a unit ignores those it lacks)
ifeq ($(WZ_BUILD),layout)
export VERILOG_TOP_PARAMS = MSAA_MAX 8 QUADS_IN_FLIGHT 64 DCACHE_KB 16 HIZ_ENTRIES 1024
else
export VERILOG_TOP_PARAMS = MSAA_MAX 8 QUADS_IN_FLIGHT 512 DCACHE_KB 64 HIZ_ENTRIES 4096
endif

# =============================================================================
# Macros
# =============================================================================

# Every shape that wz_ram_sp and wz_ram_1r1w can pick
WZ_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_2048x39 fakeram7_128x64 \
            fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
            fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS    = $(foreach m,$(WZ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(WZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# =============================================================================
# Corners
# =============================================================================

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION   = 35
export PLACE_DENSITY      = 0.55
export TNS_END_PERCENT    = 100
