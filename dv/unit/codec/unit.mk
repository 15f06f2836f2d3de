# =============================================================================
# unit.mk : Unit test of the codec
# =============================================================================

BUILD_DIR ?= build

UNIT_CODEC_DIR    := $(BUILD_DIR)/unit-codec
UNIT_CODEC_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wall -Wno-ZERODLY \
                     --timescale 1ns/100ps -j 2 --build-jobs 2
UNIT_CODEC_SRC    := rtl/wz_lint.vlt rtl/wz_pkg.sv -f rtl/common/wz_common.f -f rtl/codec/wz_codec.f \
                     -f rtl/codec/wz_codec_chk.f dv/unit/codec/wz_codec_tb.sv
UNIT_CODEC_MODEL  := dv/unit/codec/wz_codec_model.py
UNIT_CODEC_SEEDS  ?= 1 2

.PHONY: unit-codec lint-codec
unit-codec:
	rm -rf $(UNIT_CODEC_DIR)
	mkdir -p $(UNIT_CODEC_DIR)
	verilator $(UNIT_CODEC_VFLAGS) --top-module wz_codec_tb -Mdir $(UNIT_CODEC_DIR)/obj $(UNIT_CODEC_SRC) \
	  > $(UNIT_CODEC_DIR)/build.log 2>&1 || (cat $(UNIT_CODEC_DIR)/build.log; exit 1)
	for seed in $(UNIT_CODEC_SEEDS); do \
	  python3 $(UNIT_CODEC_MODEL) gen $(UNIT_CODEC_DIR)/vectors$$seed.txt $$seed || exit 1; \
	  $(UNIT_CODEC_DIR)/obj/Vwz_codec_tb +verilator+rand+reset+2 +seed=$$seed \
	    +vectors=$(UNIT_CODEC_DIR)/vectors$$seed.txt +results=$(UNIT_CODEC_DIR)/results$$seed.txt \
	    > $(UNIT_CODEC_DIR)/sim$$seed.log 2>&1 || { cat $(UNIT_CODEC_DIR)/sim$$seed.log; exit 1; }; \
	  grep -H -E "^[0-9]+ passed, 0 failed" $(UNIT_CODEC_DIR)/sim$$seed.log || { tail -40 $(UNIT_CODEC_DIR)/sim$$seed.log; exit 1; }; \
	  python3 $(UNIT_CODEC_MODEL) check $(UNIT_CODEC_DIR)/vectors$$seed.txt $(UNIT_CODEC_DIR)/results$$seed.txt \
	    > $(UNIT_CODEC_DIR)/model$$seed.log 2>&1 || { cat $(UNIT_CODEC_DIR)/model$$seed.log; exit 1; }; \
	  grep -H -E "^ratio|^[0-9]+ passed, 0 failed" $(UNIT_CODEC_DIR)/model$$seed.log || exit 1; \
	done
	@echo "unit-codec: all passed"

# The codec is not yet instantiated in wz_top, so it is linted alone at every sample ceiling
lint-codec:
	for msaa in 1 2 4 8; do \
	  verilator --lint-only -Wall --top-module wz_codec -GMSAA_MAX=$$msaa rtl/wz_lint.vlt rtl/wz_pkg.sv \
	    -f rtl/common/wz_common.f -f rtl/codec/wz_codec.f || exit 1; \
	  slang --top wz_codec -GMSAA_MAX=$$msaa rtl/wz_pkg.sv -f rtl/common/wz_common.f -f rtl/codec/wz_codec.f \
	    -q --error-limit 20 || exit 1; \
	done
	verilator --lint-only -Wall --assert --top-module wz_codec rtl/wz_lint.vlt rtl/wz_pkg.sv \
	  -f rtl/common/wz_common.f -f rtl/codec/wz_codec.f -f rtl/codec/wz_codec_chk.f
