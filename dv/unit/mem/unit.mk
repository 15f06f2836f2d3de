# =============================================================================
# unit.mk : Unit test of the memory interface
# =============================================================================

BUILD_DIR ?= build

UNIT_MEM_DIR    := $(BUILD_DIR)/unit-mem
UNIT_MEM_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wall -Wno-ZERODLY \
                   --timescale 1ns/100ps -j 2 --build-jobs 2
UNIT_MEM_SRC    := rtl/wz_lint.vlt rtl/wz_pkg.sv -f rtl/common/wz_common.f -f rtl/common/wz_common_chk.f \
                   -f rtl/mem/wz_mem.f -f rtl/mem/wz_mem_chk.f dv/unit/mem/wz_mem_if_tb.sv
UNIT_MEM_SEEDS  ?= 1 2 3
UNIT_MEM_DEPS   := rtl/wz_lint.vlt rtl/wz_pkg.sv $(shell cat rtl/common/wz_common.f rtl/common/wz_common_chk.f \
                   rtl/mem/wz_mem.f rtl/mem/wz_mem_chk.f) dv/unit/mem/wz_mem_if_tb.sv dv/unit/mem/unit.mk

.PHONY: unit-mem
unit-mem: $(UNIT_MEM_DIR)/obj/Vwz_mem_if_tb
	for seed in $(UNIT_MEM_SEEDS); do \
	  $(UNIT_MEM_DIR)/obj/Vwz_mem_if_tb +verilator+rand+reset+2 +seed=$$seed > $(UNIT_MEM_DIR)/seed$$seed.log 2>&1 \
	    || { cat $(UNIT_MEM_DIR)/seed$$seed.log; exit 1; }; \
	  grep -H -E "^[0-9]+ passed, 0 failed" $(UNIT_MEM_DIR)/seed$$seed.log || exit 1; \
	done
	@echo "unit-mem: all passed"

$(UNIT_MEM_DIR)/obj/Vwz_mem_if_tb: $(UNIT_MEM_DEPS)
	rm -rf $(UNIT_MEM_DIR)/obj
	mkdir -p $(UNIT_MEM_DIR)
	verilator $(UNIT_MEM_VFLAGS) --top-module wz_mem_if_tb -Mdir $(UNIT_MEM_DIR)/obj $(UNIT_MEM_SRC) \
	  > $(UNIT_MEM_DIR)/build.log 2>&1 || (cat $(UNIT_MEM_DIR)/build.log; exit 1)
