# =============================================================================
# unit.mk : Unit tests of the pixel path
# =============================================================================

BUILD_DIR ?= build
WZ_PKG    ?= rtl/wz_pkg.sv

UNIT_PIX_DIR    := $(BUILD_DIR)/unit-pix
UNIT_PIX_TB     := dv/unit/pix
UNIT_PIX_SEEDS  ?= 1 7
UNIT_PIX_BENCHES ?= wz_depth_convert_tb wz_sample_interp_tb wz_quad_split_tb wz_early_test_tb wz_late_test_tb
# Named cases that run on their own, as testbench:case
UNIT_PIX_CASES  ?= wz_early_test_tb:unpin_multiline wz_late_test_tb:unpin_multiline
UNIT_PIX_VFLAGS := --binary --timing --timescale 1ns/1ps --assert --x-initial unique --x-assign unique \
                   --unroll-count 8 -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0 -I$(UNIT_PIX_TB) -j 2 --build-jobs 2
UNIT_PIX_RUN    := +verilator+rand+reset+2

UNIT_PIX_COMMON := $(WZ_PKG) rtl/common/wz_ram_1r1w.sv rtl/common/wz_ram_sp.sv rtl/common/wz_fifo.sv \
                   rtl/common/wz_fifo_ram.sv rtl/common/wz_fifo_chk.sv
UNIT_PIX_RTL    := $(UNIT_PIX_TB)/wz_pix_watchdog.sv $(UNIT_PIX_COMMON) $(shell cat rtl/pix/wz_pix.f) $(shell cat rtl/pix/wz_pix_chk.f)
UNIT_PIX_MODEL  := $(UNIT_PIX_TB)/wz_pix_model_pkg.sv $(UNIT_PIX_TB)/wz_pix_cache_model.sv

# Sources and arguments of each testbench
UNIT_PIX_SRC_wz_depth_convert_tb  := $(UNIT_PIX_RTL) $(UNIT_PIX_TB)/wz_depth_convert_tb.sv
UNIT_PIX_SRC_wz_sample_interp_tb  := $(UNIT_PIX_RTL) $(UNIT_PIX_TB)/wz_sample_interp_tb.sv
UNIT_PIX_SRC_wz_quad_split_tb     := $(UNIT_PIX_RTL) $(UNIT_PIX_TB)/wz_quad_split_tb.sv
UNIT_PIX_SRC_wz_early_test_tb     := $(UNIT_PIX_RTL) $(UNIT_PIX_MODEL) $(UNIT_PIX_TB)/wz_early_test_tb.sv
UNIT_PIX_SRC_wz_late_test_tb      := $(UNIT_PIX_RTL) $(UNIT_PIX_MODEL) $(UNIT_PIX_TB)/wz_late_test_tb.sv
UNIT_PIX_ARGS_wz_depth_convert_tb := +vectors=$(UNIT_PIX_DIR)/vectors/conv.hex
UNIT_PIX_ARGS_wz_sample_interp_tb := +vectors=$(UNIT_PIX_DIR)/vectors/plane.hex

# Run one testbench, or one named case of it, on every seed and require its pass line: name, case
define unit_pix_run
	for seed in $(UNIT_PIX_SEEDS); do \
	  $(UNIT_PIX_DIR)/$(1)/V$(1) $(UNIT_PIX_RUN) +seed=$$seed $(UNIT_PIX_ARGS_$(1)) $(if $(2),+case=$(2)) \
	    > $(UNIT_PIX_DIR)/$(1)$(if $(2),.$(2)).$$seed.log 2>&1 \
	    || { tail -20 $(UNIT_PIX_DIR)/$(1)$(if $(2),.$(2)).$$seed.log; echo "RESULT FAIL $(1)$(if $(2),.$(2)).$$seed"; exit 1; }; \
	  grep -H "PASSED" $(UNIT_PIX_DIR)/$(1)$(if $(2),.$(2)).$$seed.log \
	    || { echo "RESULT FAIL $(1)$(if $(2),.$(2)).$$seed"; exit 1; }; \
	  echo "RESULT PASS $(1)$(if $(2),.$(2)).$$seed"; \
	done

endef

UNIT_PIX_CASE_RUNS = $(foreach c,$(UNIT_PIX_CASES),$(if $(filter $(word 1,$(subst :, ,$(c))),$(UNIT_PIX_BENCHES)),$(c)))

.PHONY: unit-pix
unit-pix: $(UNIT_PIX_DIR)/vectors/plane.hex $(foreach b,$(UNIT_PIX_BENCHES),$(UNIT_PIX_DIR)/$(b)/V$(b))
	$(foreach b,$(UNIT_PIX_BENCHES),$(call unit_pix_run,$(b)))
	$(foreach c,$(UNIT_PIX_CASE_RUNS),$(call unit_pix_run,$(word 1,$(subst :, ,$(c))),$(word 2,$(subst :, ,$(c)))))
	@echo "unit-pix: all passed"

$(UNIT_PIX_DIR)/vectors/plane.hex: $(UNIT_PIX_TB)/wz_pix_vectors.py
	mkdir -p $(UNIT_PIX_DIR)
	python3 $(UNIT_PIX_TB)/wz_pix_vectors.py --out $(UNIT_PIX_DIR)/vectors --seed 3

# Build one testbench: name
define unit_pix_build
$(UNIT_PIX_DIR)/$(1)/V$(1): $$(UNIT_PIX_SRC_$(1)) $(UNIT_PIX_TB)/wz_pix_shadow.svh $(UNIT_PIX_TB)/unit.mk
	rm -rf $(UNIT_PIX_DIR)/$(1)
	mkdir -p $(UNIT_PIX_DIR)
	verilator $$(UNIT_PIX_VFLAGS) --top-module $(1) -Mdir $(UNIT_PIX_DIR)/$(1) $$(UNIT_PIX_SRC_$(1)) \
	  > $(UNIT_PIX_DIR)/$(1).build.log 2>&1 || (cat $(UNIT_PIX_DIR)/$(1).build.log; exit 1)

endef

$(foreach b,$(UNIT_PIX_BENCHES),$(eval $(call unit_pix_build,$(b))))
