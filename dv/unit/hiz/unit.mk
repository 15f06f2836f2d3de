# =============================================================================
# unit.mk : Unit test of the HiZ unit
# =============================================================================

BUILD_DIR ?= build

UNIT_HIZ_DIR    := $(BUILD_DIR)/unit-hiz
UNIT_HIZ_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wall -Wno-ZERODLY \
                   --timescale 1ns/100ps -j 2 --build-jobs 2
UNIT_HIZ_SRC    := rtl/wz_lint.vlt rtl/wz_pkg.sv -f rtl/common/wz_common.f -f rtl/common/wz_common_chk.f \
                   -f rtl/hiz/wz_hiz.f -f rtl/hiz/wz_hiz_chk.f dv/unit/hiz/wz_hiz_tb.sv
UNIT_HIZ_SEEDS  ?= 1 2 3
UNIT_HIZ_DEPS   := rtl/wz_lint.vlt rtl/wz_pkg.sv $(shell cat rtl/common/wz_common.f rtl/common/wz_common_chk.f \
                   rtl/hiz/wz_hiz.f rtl/hiz/wz_hiz_chk.f) dv/unit/hiz/wz_hiz_tb.sv dv/unit/hiz/unit.mk

.PHONY: unit-hiz
unit-hiz: $(UNIT_HIZ_DIR)/obj/Vwz_hiz_tb
	for seed in $(UNIT_HIZ_SEEDS); do \
	  $(UNIT_HIZ_DIR)/obj/Vwz_hiz_tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    > $(UNIT_HIZ_DIR)/seed$$seed.log 2>&1 \
	    || { cat $(UNIT_HIZ_DIR)/seed$$seed.log; exit 1; }; \
	  grep -H -E "^[0-9]+ passed, 0 failed" $(UNIT_HIZ_DIR)/seed$$seed.log || exit 1; \
	done
	@echo "unit-hiz: all passed"

$(UNIT_HIZ_DIR)/obj/Vwz_hiz_tb: $(UNIT_HIZ_DEPS)
	rm -rf $(UNIT_HIZ_DIR)/obj
	mkdir -p $(UNIT_HIZ_DIR)
	verilator $(UNIT_HIZ_VFLAGS) --top-module wz_hiz_tb -Mdir $(UNIT_HIZ_DIR)/obj $(UNIT_HIZ_SRC) \
	  > $(UNIT_HIZ_DIR)/build.log 2>&1 || (cat $(UNIT_HIZ_DIR)/build.log; exit 1)
