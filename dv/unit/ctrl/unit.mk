# =============================================================================
# unit.mk : Control unit test
# =============================================================================

CTRL_TB_DIR := $(BUILD_DIR)/unit-ctrl
CTRL_SRCS   := rtl/wz_pkg.sv $(shell cat rtl/common/wz_common.f rtl/ctrl/wz_ctrl.f) \
               $(shell cat rtl/common/wz_common_chk.f rtl/ctrl/wz_ctrl_chk.f) dv/unit/ctrl/wz_control_tb.sv

.PHONY: unit-ctrl
unit-ctrl: $(CTRL_TB_DIR)/Vwz_control_tb
	$(CTRL_TB_DIR)/Vwz_control_tb +verilator+rand+reset+2 +verilator+seed+5

$(CTRL_TB_DIR)/Vwz_control_tb: $(CTRL_SRCS) dv/unit/ctrl/unit.mk
	@mkdir -p $(CTRL_TB_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
	  --x-assign unique --build-jobs 2 -O2 \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --top-module wz_control_tb -Mdir $(CTRL_TB_DIR)/obj \
	  -o ../Vwz_control_tb $(CTRL_SRCS)
