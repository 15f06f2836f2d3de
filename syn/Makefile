# =============================================================================
# Makefile : Synthesis and layout through the OpenROAD flow
# =============================================================================

SHELL     := /bin/bash
WZ_ROOT   := $(abspath ..)
BUILD_DIR ?= $(WZ_ROOT)/build/syn
NUM_CORES ?= $(shell nproc)
export WZ_ROOT NUM_CORES
export TMPDIR := /tmp

ifndef FLOW_HOME
$(error FLOW_HOME is not set, the OpenROAD flow scripts are required)
endif

FLOW   = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(WZ_ROOT)/syn/config.mk WORK_HOME=$(BUILD_DIR)
REPORT = $(FLOW) run RUN_SCRIPT=$(WZ_ROOT)/syn/wz_report.tcl RUN_LOG_NAME_STEM=wz_report_$(1)

# Units alone as top, with their file lists
UNITS      = wz_control wz_tile_front wz_hiz wz_depth_cache wz_quad_split wz_sample_interp wz_early_test \
             wz_order_tracker wz_late_test wz_tile_table wz_mem_if wz_codec_enc wz_codec_dec
UNIT_LISTS = rtl/wz_pkg.sv rtl/common/wz_common.f $(UNIT_FILES_$*)
UNIT_FILES_wz_control        = rtl/ctrl/wz_ctrl.f
UNIT_FILES_wz_tile_front     = rtl/front/wz_front.f rtl/pix/wz_depth_convert.sv
UNIT_FILES_wz_hiz            = rtl/hiz/wz_hiz.f
UNIT_FILES_wz_depth_cache    = rtl/codec/wz_codec.f rtl/cache/wz_cache.f
UNIT_FILES_wz_order_tracker  = rtl/order/wz_order.f
UNIT_FILES_wz_quad_split     = rtl/pix/wz_pix.f
UNIT_FILES_wz_sample_interp  = rtl/pix/wz_pix.f
UNIT_FILES_wz_early_test     = rtl/pix/wz_pix.f
UNIT_FILES_wz_late_test      = rtl/pix/wz_pix.f
UNIT_FILES_wz_tile_table     = rtl/ttab/wz_ttab.f
UNIT_FILES_wz_mem_if         = rtl/mem/wz_mem.f
UNIT_FILES_wz_codec_enc      = rtl/codec/wz_codec.f
UNIT_FILES_wz_codec_dec      = rtl/codec/wz_codec.f

.PHONY: synth pnr pnr-units

# Generic gates and flops per module of one unit, hierarchy kept, before technology mapping
YOSYS      ?= yosys
STAT_STUBS  = dv/unit/common/wz_asap7_macro_stubs.sv
STAT_SCRIPT = setattr -unset init; hierarchy -top $*; proc; opt_clean; techmap; opt -fast

stat-%:
	@mkdir -p $(BUILD_DIR)
	cd $(WZ_ROOT) && syn/flatten_filelist.sh $(UNIT_LISTS) > $(BUILD_DIR)/stat_$*.f
	cd $(WZ_ROOT) && $(YOSYS) -q -l $(BUILD_DIR)/stat_$*.log -p "read_slang --keep-hierarchy --unroll-limit=100000 \
	  -D WZ_ASAP7_MACROS $(STAT_STUBS) -f $(BUILD_DIR)/stat_$*.f --top $*; $(STAT_SCRIPT); \
	  tee -q -o $(BUILD_DIR)/stat_$*.txt stat"
	@grep -q "design hierarchy" $(BUILD_DIR)/stat_$*.txt

# Full size: synthesis, then setup at WC and hold at BC on the netlist
synth:
	$(FLOW) WZ_BUILD=default synth
	$(call REPORT,synth) WZ_BUILD=default WZ_REPORT_STAGE=synth WZ_REPORT_DB=1_synth.odb \
	  WZ_REPORT_SDC=1_synth.sdc WZ_REPORT_FILE=$(BUILD_DIR)/synth_summary.txt

# Layout build: 16 KB cache, 64 quads in flight, routed and checked at both corners
pnr:
	$(FLOW) WZ_BUILD=layout finish
	$(call REPORT,final) WZ_BUILD=layout WZ_REPORT_STAGE=final WZ_REPORT_DB=6_final.odb \
	  WZ_REPORT_SDC=6_final.sdc WZ_REPORT_FILE=$(BUILD_DIR)/pnr_summary.txt

# One unit alone as top: full size (make unit-wz_tile_front) or laid out at the layout size
UNIT_ARGS = WZ_TOP=$* WZ_FILELISTS="$(UNIT_LISTS)"

unit-%:
	$(FLOW) WZ_BUILD=default $(UNIT_ARGS) synth
	$(call REPORT,synth) WZ_BUILD=default $(UNIT_ARGS) WZ_REPORT_STAGE=synth WZ_REPORT_DB=1_synth.odb \
	  WZ_REPORT_SDC=1_synth.sdc WZ_REPORT_FILE=$(BUILD_DIR)/unit_$*.txt

pnr-unit-%:
	$(FLOW) WZ_BUILD=layout $(UNIT_ARGS) finish
	$(call REPORT,final) WZ_BUILD=layout $(UNIT_ARGS) WZ_REPORT_STAGE=final WZ_REPORT_DB=6_final.odb \
	  WZ_REPORT_SDC=6_final.sdc WZ_REPORT_FILE=$(BUILD_DIR)/pnr_$*.txt

pnr-units: $(addprefix pnr-unit-,$(UNITS))
