# =============================================================================
# Makefile : Synthesis and layout through the OpenROAD flow
# =============================================================================

WZ_ROOT   := $(abspath ..)
BUILD_DIR ?= $(WZ_ROOT)/build/syn
NUM_CORES ?= $(shell nproc)
export WZ_ROOT NUM_CORES
export TMPDIR := /tmp

ifndef FLOW_HOME
$(error FLOW_HOME is not set: the OpenROAD flow scripts are required)
endif

FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(WZ_ROOT)/syn/config.mk \
       WORK_HOME=$(BUILD_DIR) FLOW_VARIANT=$(WZ_BUILD)

.PHONY: synth pnr

# Full size: synthesis, then timing of the netlist at both corners
synth: WZ_BUILD = default
synth:
	$(FLOW) WZ_BUILD=default synth
	$(FLOW) WZ_BUILD=default floorplan

# Layout build: 16 KB cache, 64 quads in flight, every net routed
pnr: WZ_BUILD = layout
pnr:
	$(FLOW) WZ_BUILD=layout finish
