# =============================================================================
# Makefile : Build, lint, test and sign-off entry points
# =============================================================================

SHELL      := /bin/bash
BUILD_DIR  ?= build
JOBS       ?= 4
export TMPDIR := /tmp

VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3

TOP        := wz_top
TOP_F      := rtl/wz_top.f
CHK_F      := rtl/wz_chk.f
LINT_VLT   := rtl/wz_lint.vlt

# Shipped builds: MSAA_MAX QUADS_IN_FLIGHT DCACHE_KB HIZ_ENTRIES
BUILD_default := 8 512 64 4096
BUILD_layout  := 8 64 16 1024
BUILD_min     := 1 64 16 1024
BUILD_msaa2   := 2 128 32 2048
BUILD_msaa4   := 4 256 64 4096
BUILDS        := default layout min msaa2 msaa4

build_params = $(word 1,$(BUILD_$(1))) $(word 2,$(BUILD_$(1))) $(word 3,$(BUILD_$(1))) $(word 4,$(BUILD_$(1)))
gparams = -GMSAA_MAX=$(word 1,$(BUILD_$(1))) -GQUADS_IN_FLIGHT=$(word 2,$(BUILD_$(1))) \
          -GDCACHE_KB=$(word 3,$(BUILD_$(1))) -GHIZ_ENTRIES=$(word 4,$(BUILD_$(1)))

.PHONY: all lint elab test unit-tests model formal mutants synth pnr clean help

all: lint elab test

help:
	@echo "make lint     Verilator -Wall and slang on every shipped build"
	@echo "make elab     Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make test     unit and top-level tests (self-checking)"
	@echo "make model    Murphi protocol models (outside CI)"
	@echo "make formal   SymbiYosys proofs"
	@echo "make mutants  planted-fault runs from dv/mutants/mutants.tsv"
	@echo "make synth    full-size synthesis and timing on ASAP7"
	@echo "make pnr      layout build through the OpenROAD flow"

# =============================================================================
# Lint
# =============================================================================

LINT_TARGETS := $(addprefix lint-,$(BUILDS))

lint: $(LINT_TARGETS) lint-chk
	@echo "lint: all builds clean"

lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_VLT) -f $(TOP_F) $(call gparams,$*)
	$(SLANG) --top $(TOP) -f $(TOP_F) $(call gparams,$*) -q --error-limit 20

lint-chk:
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) $(LINT_VLT) -f $(TOP_F) -f $(CHK_F)

# =============================================================================
# Elaboration
# =============================================================================

# The smallest builds run in CI. The default build (make elab-default) ran out of
# memory on the shared machine before it finished, so it stays outside CI for now.
ELAB_BUILDS  := layout min
ELAB_TARGETS := $(addprefix elab-,$(ELAB_BUILDS))
ELAB_STUBS   := dv/unit/common/wz_asap7_macro_stubs.sv

elab: $(ELAB_TARGETS)
	@echo "elab: no latch, combinational loop, undriven or multiply driven net"

# The RAM wrappers are read with their ASAP7 macro tiling, so every storage
# array is a black-box macro here. This keeps the flop arrays of the behavioral
# RAM models out of the check, which did not finish on them in CI time. It is
# sound because each macro registers its read data, so no combinational path
# runs through one, and the wrappers' own logic is still checked. The macros'
# pins are declared in the stubs, so their outputs count as drivers.
elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang -D WZ_ASAP7_MACROS $(ELAB_STUBS) -f $(TOP_F) \
	  --top $(TOP) $(call gparams,$*); hierarchy -check -top $(TOP); proc; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  scc -expect 0; check -assert"
	@grep -q "Found and expected 0 SCCs" $(BUILD_DIR)/elab/$*.log
	@grep -q "Found and reported 0 problems" $(BUILD_DIR)/elab/$*.log
	@echo "elab-$*: no latch, loop, undriven or multiply driven net"

# =============================================================================
# Tests
# =============================================================================

UNIT_MK := $(wildcard dv/unit/*/unit.mk)
include $(UNIT_MK)
-include dv/tb/top.mk

UNIT_TARGETS := $(patsubst dv/unit/%/unit.mk,unit-%,$(UNIT_MK))

unit-tests: $(UNIT_TARGETS)

test:
	@$(PYTHON) scripts/run_tests.py --build-dir $(BUILD_DIR) --jobs $(JOBS) $(UNIT_TARGETS) test-top $(RANGE_TARGETS)

# =============================================================================
# Models, formal, mutants
# =============================================================================

model:
	$(MAKE) -C model BUILD_DIR=$(abspath $(BUILD_DIR))/model

-include formal/*/formal.mk
FORMAL_TARGETS := $(patsubst formal/%/formal.mk,formal-%,$(wildcard formal/*/formal.mk))

formal: $(FORMAL_TARGETS)

mutants:
	$(PYTHON) scripts/mutants.py run --all --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS)

mutants-ci:
	$(PYTHON) scripts/mutants.py run --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS) --timeout 1800

# =============================================================================
# Synthesis and layout
# =============================================================================

synth:
	$(MAKE) -C syn synth BUILD_DIR=$(abspath $(BUILD_DIR))/synth

pnr:
	$(MAKE) -C syn pnr BUILD_DIR=$(abspath $(BUILD_DIR))/pnr

clean:
	rm -rf $(BUILD_DIR)

# =============================================================================
# Continuous integration
# =============================================================================

.PHONY: ci
ci:
	$(MAKE) --no-print-directory -j$(JOBS) lint
	$(MAKE) --no-print-directory -j2 elab
	$(MAKE) --no-print-directory mutants-ci
	$(MAKE) --no-print-directory test
