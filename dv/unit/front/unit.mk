# =============================================================================
# unit.mk : Tile front unit tests
# =============================================================================

FRONT_TB_DIR := $(BUILD_DIR)/unit-front
FRONT_RTL    := rtl/wz_pkg.sv $(shell cat rtl/common/wz_common.f) rtl/pix/wz_depth_convert.sv \
                $(shell cat rtl/front/wz_front.f)
FRONT_CHK    := $(shell cat rtl/common/wz_common_chk.f rtl/front/wz_front_chk.f)
FRONT_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
                --x-assign unique --build-jobs 2 -O2 \
                -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
FRONT_RUN    := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: unit-front
FRONT_BENCHES ?= convert front
FRONT_BIN_convert := $(FRONT_TB_DIR)/Vwz_depth_convert_tb
FRONT_BIN_front   := $(FRONT_TB_DIR)/Vwz_tile_front_tb

unit-front: $(foreach b,$(FRONT_BENCHES),$(FRONT_BIN_$(b)))
	@set -o pipefail; status=0; rm -f $(addprefix $(FRONT_TB_DIR)/,convert.log front.log); \
	for bench in $(FRONT_BENCHES); do \
	  case $$bench in convert) sim=$(FRONT_BIN_convert) ;; *) sim=$(FRONT_BIN_front) ;; esac; \
	  $$sim $(FRONT_RUN) | tee $(FRONT_TB_DIR)/$$bench.log || status=1; \
	done; \
	passed=$$(cat $(FRONT_BENCHES:%=$(FRONT_TB_DIR)/%.log) | grep -c '^PASS: '); \
	failed=$$(cat $(FRONT_BENCHES:%=$(FRONT_TB_DIR)/%.log) | grep -c '^FAIL: '); \
	echo "$$passed passed, $$failed failed"; \
	test $$status -eq 0 -a $$failed -eq 0 -a $$passed -gt 0

$(FRONT_TB_DIR)/Vwz_tile_front_tb: $(FRONT_RTL) $(FRONT_CHK) dv/unit/front/wz_tile_front_tb.sv dv/unit/front/unit.mk
	@mkdir -p $(FRONT_TB_DIR)
	$(VERILATOR) $(FRONT_VFLAGS) --top-module wz_tile_front_tb -Mdir $(FRONT_TB_DIR)/obj_front \
	  -o ../Vwz_tile_front_tb $(FRONT_RTL) $(FRONT_CHK) dv/unit/front/wz_tile_front_tb.sv

$(FRONT_TB_DIR)/Vwz_depth_convert_tb: rtl/wz_pkg.sv rtl/pix/wz_depth_convert.sv dv/unit/front/wz_depth_convert_tb.sv
	@mkdir -p $(FRONT_TB_DIR)
	$(VERILATOR) $(FRONT_VFLAGS) --top-module wz_depth_convert_tb -Mdir $(FRONT_TB_DIR)/obj_convert \
	  -o ../Vwz_depth_convert_tb $^
