# =============================================================================
# Makefile : Build, lint, test and sign-off entry points
# =============================================================================

SHELL      := /bin/bash
BUILD_DIR  ?= build
JOBS       ?= 4
export TMPDIR := /tmp

# Verilator's C++ builds run make -j with the anonymous-pipe job server. With
# the named-pipe default of make 4.4 some of them were left waiting for a job
# slot with no job running.
MAKEFLAGS += --jobserver-style=pipe

# Verilator's C++ compiles go through ccache where it is installed, so that the
# copy of a planted fault recompiles only the files that its line changes
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE                 := $(shell command -v ccache 2>/dev/null)
endif
export OBJCACHE
export CCACHE_DIR        ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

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
	@echo "RESULT PASS lint.$*"

lint-chk:
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) $(LINT_VLT) -f $(TOP_F) -f $(CHK_F)
	@echo "RESULT PASS lint.chk"

# =============================================================================
# Elaboration
# =============================================================================

# The minimum build is read whole and flattened, so a combinational loop that
# runs through several units is found there. The default and layout builds do
# not fit in memory that way, so each is read once per unit, with the top and
# that one unit elaborated and every other unit a black box. The unit then sees
# exactly the parameters that the top gives it.
ELAB_UNITS   := wz_control wz_tile_front wz_hiz wz_depth_cache wz_quad_split wz_sample_interp \
                wz_early_test wz_order_tracker wz_late_test wz_tile_table wz_mem_if
ELAB_WHOLE   := min
ELAB_SPLIT   := default layout
ELAB_PARTS   := top $(ELAB_UNITS)
ELAB_STUBS   := dv/unit/common/wz_asap7_macro_stubs.sv
ELAB_TARGETS := $(addprefix elab-,$(ELAB_WHOLE)) \
                $(foreach b,$(ELAB_SPLIT),$(addprefix elab-$(b)-,$(ELAB_PARTS)))

# The RAM wrappers are read with their ASAP7 macro tiling, so every storage
# array is a black-box macro here. This keeps the flop arrays of the behavioral
# RAM models out of the check, which did not finish on them in CI time. It is
# sound because each macro registers its read data, so no combinational path
# runs through one, and the wrappers' own logic is still checked. The macros'
# pins are declared in the stubs, so their outputs count as drivers. The loop
# unroll limit is the one the synthesis flow passes to the same reader.
ELAB_READ  = read_slang --unroll-limit=100000 -D WZ_ASAP7_MACROS $(ELAB_STUBS) -f $(TOP_F) --top $(TOP)
ELAB_CHECK = hierarchy -check -top $(TOP); proc; opt_clean; \
             select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; scc -expect 0; check -assert

# Run one elaboration and require both verdict lines: name, build, black boxes, extra commands
define elab_rule
.PHONY: elab-$(1)
elab-$(1):
	@mkdir -p $$(BUILD_DIR)/elab
	$$(YOSYS) -q -l $$(BUILD_DIR)/elab/$(1).log -p "$$(ELAB_READ) $$(call gparams,$(2)) \
	  $(addprefix --blackboxed-module ,$(3)); $(4) $$(ELAB_CHECK)"
	@grep -q "Found and expected 0 SCCs" $$(BUILD_DIR)/elab/$(1).log
	@grep -q "Found and reported 0 problems" $$(BUILD_DIR)/elab/$(1).log
	@echo "RESULT PASS elab.$(1)"

endef

$(foreach b,$(ELAB_WHOLE),$(eval $(call elab_rule,$(b),$(b),,)))
$(foreach b,$(ELAB_SPLIT),$(foreach u,$(ELAB_UNITS),\
  $(eval $(call elab_rule,$(b)-$(u),$(b),$(filter-out $(u),$(ELAB_UNITS)),))))

# The top alone also proves that every listed unit is instantiated, so that no
# unit run passes on an empty unit
$(foreach b,$(ELAB_SPLIT),$(eval $(call elab_rule,$(b)-top,$(b),$(ELAB_UNITS),\
  $(foreach u,$(ELAB_UNITS),select -assert-count 1 t:$(u);))))

$(foreach b,$(ELAB_SPLIT),$(eval elab-$(b): $(addprefix elab-$(b)-,$(ELAB_PARTS))))

.PHONY: elab $(addprefix elab-,$(ELAB_SPLIT))
elab: $(ELAB_TARGETS)
	@echo "elab: no latch, combinational loop, undriven or multiply driven net"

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

# Each joined row is its own target, so that CI can run the rows beside the tests
MUTANT_IDS     := $(shell $(PYTHON) scripts/mutants.py list)
MUTANT_TARGETS := $(addprefix mutant-,$(MUTANT_IDS))
MUTANT_AFTER   := $(shell $(PYTHON) scripts/mutants.py list --after)

.PHONY: mutants mutants-ci
mutants:
	$(PYTHON) scripts/mutants.py run --all --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS)

mutants-ci:
	$(PYTHON) scripts/mutants.py run --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS)

mutant-%:
	@$(PYTHON) scripts/mutants.py run --ids $* --build-dir $(BUILD_DIR)/mutants --jobs 1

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

# All stages share one pool of JOBS cores. The targets start longest first, and
# a target claims the cores it keeps busy. The top-level testbench is built by
# its own target, and its scenes start when the build has ended, so each claims
# its cores only while it uses them. The whole-design elaboration starts at once
# and the short checks fill the gaps. CI_SELECT (make patterns) runs a subset.
CI_HALF      := $(if $(filter 1 2,$(JOBS)),$(JOBS),$(shell echo $$(( $(JOBS) * 3 / 4 ))))
CI_ELAB      := $(foreach u,wz_late_test wz_early_test wz_depth_cache,elab-default-$(u) elab-layout-$(u))
CI_UNITS     := $(filter unit-cache unit-order,$(UNIT_TARGETS)) $(filter-out unit-cache unit-order,$(UNIT_TARGETS))
CI_ALL       := tb-build elab-min test-top $(CI_ELAB) $(RANGE_TARGETS) $(MUTANT_TARGETS) $(CI_UNITS) \
                $(filter-out elab-min $(CI_ELAB),$(ELAB_TARGETS)) $(LINT_TARGETS) lint-chk lint-codec
CI_TARGETS   := $(if $(CI_SELECT),$(filter $(CI_SELECT),$(CI_ALL)),$(CI_ALL))
CI_WEIGHTS   := tb-build=$(CI_HALF) test-top=$(CI_HALF) $(addsuffix =2,$(RANGE_TARGETS))
CI_STAGES    := 'lint=lint-*' 'elab=elab-*' 'mutants=mutant-*' 'test=*'
CI_MUTANTS   := $(if $(MUTANT_IDS),,mutants-ci)

.PHONY: ci
ci:
	@TB_JOBS=$(CI_HALF) TB_BUILD_JOBS=$(CI_HALF) $(PYTHON) scripts/run_tests.py --build-dir $(BUILD_DIR) \
	  --jobs $(JOBS) --timeout 3600 --after test-top=tb-build $(addprefix --after ,$(MUTANT_AFTER)) $(if $(CI_SELECT),--partial) \
	  $(addprefix --weight ,$(CI_WEIGHTS)) $(addprefix --stage ,$(CI_STAGES)) $(CI_TARGETS) $(CI_MUTANTS)
