# =============================================================================
# unit.mk : Unit test of the tile table
# =============================================================================

BUILD_DIR ?= build

UNIT_TTAB_DIR    := $(BUILD_DIR)/unit-ttab
UNIT_TTAB_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wall -Wno-ZERODLY \
                   --timescale 1ns/100ps -j 2 --build-jobs 2
UNIT_TTAB_SRC    := rtl/wz_lint.vlt rtl/wz_pkg.sv -f rtl/common/wz_common.f -f rtl/common/wz_common_chk.f \
                   -f rtl/ttab/wz_ttab.f -f rtl/ttab/wz_ttab_chk.f dv/unit/ttab/wz_tile_table_tb.sv
UNIT_TTAB_SEEDS  ?= 1 2 3
UNIT_TTAB_ANY    ?= 1
UNIT_TTAB_DEPS   := rtl/wz_lint.vlt rtl/wz_pkg.sv $(shell cat rtl/common/wz_common.f rtl/common/wz_common_chk.f \
                    rtl/ttab/wz_ttab.f rtl/ttab/wz_ttab_chk.f) dv/unit/ttab/wz_tile_table_tb.sv dv/unit/ttab/unit.mk

.PHONY: unit-ttab
unit-ttab: $(UNIT_TTAB_DIR)/obj/Vwz_tile_table_tb $(if $(filter 1,$(UNIT_TTAB_ANY)),$(UNIT_TTAB_DIR)/obj_any/Vwz_tile_table_tb)
	for seed in $(UNIT_TTAB_SEEDS); do \
	  $(UNIT_TTAB_DIR)/obj/Vwz_tile_table_tb +verilator+rand+reset+2 +seed=$$seed > $(UNIT_TTAB_DIR)/seed$$seed.log 2>&1 \
	    || { cat $(UNIT_TTAB_DIR)/seed$$seed.log; exit 1; }; \
	  grep -H -E "^[0-9]+ passed, 0 failed" $(UNIT_TTAB_DIR)/seed$$seed.log || exit 1; \
	done
ifeq ($(UNIT_TTAB_ANY),1)
	$(UNIT_TTAB_DIR)/obj_any/Vwz_tile_table_tb +verilator+rand+reset+2 +seed=1 > $(UNIT_TTAB_DIR)/any_order.log 2>&1 \
	  || { cat $(UNIT_TTAB_DIR)/any_order.log; exit 1; }
	grep -H -E "^[0-9]+ passed, 0 failed" $(UNIT_TTAB_DIR)/any_order.log
endif
	@echo "unit-ttab: all passed"

# In order and any order of memory responses
$(UNIT_TTAB_DIR)/obj/Vwz_tile_table_tb: $(UNIT_TTAB_DEPS)
	rm -rf $(UNIT_TTAB_DIR)/obj
	mkdir -p $(UNIT_TTAB_DIR)
	verilator $(UNIT_TTAB_VFLAGS) --top-module wz_tile_table_tb -Mdir $(UNIT_TTAB_DIR)/obj $(UNIT_TTAB_SRC) \
	  > $(UNIT_TTAB_DIR)/build.log 2>&1 || (cat $(UNIT_TTAB_DIR)/build.log; exit 1)

$(UNIT_TTAB_DIR)/obj_any/Vwz_tile_table_tb: $(UNIT_TTAB_DEPS)
	rm -rf $(UNIT_TTAB_DIR)/obj_any
	mkdir -p $(UNIT_TTAB_DIR)
	verilator $(UNIT_TTAB_VFLAGS) -GCacheInOrder=0 --top-module wz_tile_table_tb -Mdir $(UNIT_TTAB_DIR)/obj_any \
	  $(UNIT_TTAB_SRC) > $(UNIT_TTAB_DIR)/build_any.log 2>&1 || (cat $(UNIT_TTAB_DIR)/build_any.log; exit 1)
