# =============================================================================
# top.mk : Top-level testbench build and scene tests
# =============================================================================

BUILD_DIR     ?= build
PYTHON        ?= python3
VERILATOR     ?= verilator

TB_DIR        := $(BUILD_DIR)/tb
TB_OBJ        := $(TB_DIR)/obj
TB_SIM        := $(TB_OBJ)/Vwz_tb_top
TB_SOURCES    := dv/tb/wz_tb_pkg.sv dv/tb/wz_tb_axi_mem.sv dv/tb/wz_tb_apb.sv dv/tb/wz_tb_raster.sv \
                 dv/tb/wz_tb_shader.sv dv/tb/wz_tb_cbe.sv dv/tb/wz_tb_cover.sv dv/tb/wz_tb_probes.sv dv/tb/wz_tb_inject.sv dv/tb/wz_tb_top.sv
TB_RTL        := $(shell find rtl -name '*.sv' -o -name '*.f' 2>/dev/null)
TB_ALL_CASES  := $(sort $(wildcard dv/tests/cases/*.scn))
TB_FILTER     ?=
TB_JOBS       ?= 2
RANGE_JOBS    ?= 2
TB_PLUSARGS   ?=
TB_RANDOM     ?= 0
TB_RANDOM_SEED ?= 1
TB_BUILD_JOBS ?= 2

# The longest scenes start first, so that the scene pool ends evenly
TB_LONG       := cache_eviction perf_frame_layers_d24s8 fast_clear_evict fast_clear_evicting \
                 perf_frame_planar_d32fs8 planar_traffic_d24s8_4x evict_refetch_shader_depth \
                 abort_outstanding_discard_invalidate range_1x abort_drain perf_throughput_4x \
                 abort_outstanding_drain_invalidate abort_outstanding_drain equal_prepass \
                 abort_outstanding_discard perf_frame_mesh_d24s8 hiz_bounds_discard
TB_LONG_CASES := $(foreach name,$(TB_LONG),$(filter dv/tests/cases/$(name).scn,$(TB_ALL_CASES)))
TB_CASES      ?= $(TB_LONG_CASES) $(filter-out $(TB_LONG_CASES),$(TB_ALL_CASES))

# Random initial state and assertions on
TB_VBASE      := --binary --timing --assert --top-module wz_tb_top --timescale 1ns/1ps \
                 --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style

# Per-cycle code at TB_COPT. Verilator's slow files (constructors, static and
# initial settling) run only at the start and the end, so they stay at -O0 to
# save compile time.
TB_COPT       ?= -O1
RANGE_COPT    ?= -O1
tb_copt        = -MAKEFLAGS "OPT_FAST=$(1) OPT_GLOBAL=$(1) OPT_SLOW=-O0"
TB_VFLAGS     := $(TB_VBASE) $(call tb_copt,$(TB_COPT)) --build-jobs $(TB_BUILD_JOBS) -j $(TB_BUILD_JOBS)
RANGE_VFLAGS  := $(TB_VBASE) $(call tb_copt,$(RANGE_COPT)) --build-jobs 2 -j 2

.PHONY: test-top tb-build test-top-random

tb-build: $(TB_SIM)
	@echo "RESULT PASS build.tb_top"

$(TB_SIM): $(TB_SOURCES) $(TB_RTL) dv/tb/top.mk
	@mkdir -p $(TB_OBJ)
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_OBJ) -f rtl/wz_top.f -f rtl/wz_chk.f $(TB_SOURCES) \
	  > $(TB_DIR)/build.log 2>&1 || { tail -40 $(TB_DIR)/build.log; exit 1; }

test-top: $(TB_SIM)
	$(PYTHON) dv/model/wz_top_test.py --sim $(TB_SIM) --build $(TB_DIR) --jobs $(TB_JOBS) \
	  --filter '$(TB_FILTER)' $(addprefix --plusarg=,$(TB_PLUSARGS)) $(TB_CASES)

# =============================================================================
# Build range
# =============================================================================

# Each shipped build other than the default gets its own testbench and a short
# subset of scenes. Every build must reach the common cover points, and the
# smallest must also fill its late slots and its order ring.
RANGE_BUILDS       := min layout msaa2 msaa4
RANGE_REPORT       := hiz_pending_report_d24s8_1x hiz_pending_report_d16_1x hiz_pending_report_culled_1x \
                      hiz_pending_report_d32fs8_2x hiz_pending_report_passed_2x hiz_pending_report_tiles_2x
RANGE_CASES_min    := range_1x evict_refetch_shader_depth report_queue_1x poison_request_deadlock \
                      abort_discard_drop_untagged abort_discard_late_read hiz_report_newest_writer \
                      hiz_wb_error_persistent hiz_fill_request_stable ttab_wb_error_persistent \
                      poison_flush_wb_run poison_all_entries_min poison_random_blocks_min \
                      poison_random_wb_min hiz_cull_direct_d16_write_1x hiz_cull_direct_d24s8_write_1x \
                      hiz_cull_direct_d32fs8_write_1x hiz_pending_fill_error_1x hiz_pending_evict_min \
                      hiz_pending_store_error tile_order_resident_1x tile_order_poison_block_4x \
                      tile_order_evict $(RANGE_REPORT)
RANGE_CASES_layout := range_1x stencil_d32fs8_8x evict_refetch_shader_depth miss_units_cleared_16k
RANGE_CASES_msaa2  := range_1x commits_backpressure evict_refetch_shader_depth hiz_cull_direct_d16_write_2x \
                      hiz_cull_direct_d24s8_write_2x hiz_cull_direct_d32fs8_write_2x hiz_pending_fill_error_4x \
                      hiz_pending_second_writer hiz_pending_abort_discard tile_order_resident_1x \
                      tile_order_resident_4x tile_order_fast_clear $(RANGE_REPORT)
RANGE_CASES_msaa4  := range_1x shader_depth
RANGE_COVER        := dc_miss,dc_evict,late_quad,raster_stall,issue_stall,cbe_stall
RANGE_COVER_min    := $(RANGE_COVER),ring_full,late_slots_full
# Scenes above a build's MSAA ceiling run at the ceiling, so that one-unit tiles fill the
# small caches (the 4x eviction scene at 1x and 2x)
RANGE_CLAMP        := --clamp-samples
RANGE_TARGETS      := $(addprefix test-range-,$(RANGE_BUILDS))

.PHONY: $(RANGE_TARGETS)

$(BUILD_DIR)/tb-%/obj/Vwz_tb_top: $(TB_SOURCES) $(TB_RTL) dv/tb/top.mk
	@mkdir -p $(BUILD_DIR)/tb-$*/obj
	$(VERILATOR) $(RANGE_VFLAGS) $(call gparams,$*) --Mdir $(BUILD_DIR)/tb-$*/obj -f rtl/wz_top.f -f rtl/wz_chk.f \
	  $(TB_SOURCES) > $(BUILD_DIR)/tb-$*/build.log 2>&1 || { tail -40 $(BUILD_DIR)/tb-$*/build.log; exit 1; }

$(RANGE_TARGETS): test-range-%: $(BUILD_DIR)/tb-%/obj/Vwz_tb_top
	$(PYTHON) dv/model/wz_top_test.py --sim $< --build $(BUILD_DIR)/tb-$* --jobs $(RANGE_JOBS) \
	  --max-samples $(word 1,$(BUILD_$*)) $(RANGE_CLAMP) --require-cover '$(or $(RANGE_COVER_$*),$(RANGE_COVER))' \
	  $(addprefix --plusarg=,$(TB_PLUSARGS)) $(patsubst %,dv/tests/cases/%.scn,$(RANGE_CASES_$*))

# Longer random runs, outside CI
test-top-random: $(TB_SIM)
	$(PYTHON) dv/model/wz_top_test.py --sim $(TB_SIM) --build $(TB_DIR) --jobs $(TB_JOBS) \
	  --random $(TB_RANDOM) --random-seed $(TB_RANDOM_SEED)

# =============================================================================
# Seed sweep, outside CI
# =============================================================================

# Random and eviction-heavy scenes on new seeds in every shipped build. Surfaces
# above a build's MSAA ceiling run at the ceiling, and each such run says so.
# The three mixed random scenes differ only in their seed line, so under a seed
# override they are one scene and only the first is run.
SWEEP_SEEDS  ?= $(shell seq 9101 9120)
SWEEP_BUILDS ?= default min layout msaa2 msaa4
SWEEP_SCENES ?= mixed_random_2721 cache_eviction evict_refetch_shader_depth shader_depth fast_clear \
                fast_clear_evict fast_clear_evicting fast_clear_resident write_queue_full_evict
SWEEP_JOBS   ?= 2
SWEEP_DIR    := $(BUILD_DIR)/sweep

sweep_sim = $(if $(filter default,$(1)),$(TB_SIM),$(BUILD_DIR)/tb-$(1)/obj/Vwz_tb_top)

.PHONY: sweep

sweep: $(foreach build,$(SWEEP_BUILDS),$(call sweep_sim,$(build)))
	@mkdir -p $(SWEEP_DIR)
	@status=0; \
	$(foreach build,$(SWEEP_BUILDS),$(PYTHON) dv/model/wz_top_test.py --sim $(call sweep_sim,$(build)) \
	  --build $(SWEEP_DIR)/$(build) --jobs $(SWEEP_JOBS) --max-samples $(word 1,$(BUILD_$(build))) \
	  --clamp-samples --label $(build) $(addprefix --seed ,$(SWEEP_SEEDS)) \
	  $(patsubst %,dv/tests/cases/%.scn,$(SWEEP_SCENES)) > $(SWEEP_DIR)/$(build).log 2>&1 || status=1;) \
	grep -h '^SWEEP' $(addprefix $(SWEEP_DIR)/,$(addsuffix .log,$(SWEEP_BUILDS))) > $(SWEEP_DIR)/sweep.txt; \
	cat $(SWEEP_DIR)/sweep.txt; \
	echo "sweep: $$(grep -c ' PASS' $(SWEEP_DIR)/sweep.txt) passed, $$(grep -c ' FAIL' $(SWEEP_DIR)/sweep.txt) failed"; \
	exit $$status
