# =============================================================================
# unit.mk : Unit tests of the common wrappers
# =============================================================================

BUILD_DIR ?= build
WZ_PKG    ?= rtl/wz_pkg.sv

UNIT_COMMON_DIR    := $(BUILD_DIR)/unit-common
UNIT_COMMON_TB     := dv/unit/common
UNIT_COMMON_STUBS  := $(UNIT_COMMON_TB)/wz_asap7_macro_stubs.sv
UNIT_COMMON_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wall -Wno-ZERODLY \
                      --timescale 1ns/100ps -j 2 --build-jobs 2
UNIT_COMMON_RUN    := +verilator+rand+reset+2

# Build, run and require the summary line: name, top, parameters, sources
define unit_common_sim
	verilator $(UNIT_COMMON_VFLAGS) --top-module $(2) $(3) -Mdir $(UNIT_COMMON_DIR)/$(1) $(4) \
	  > $(UNIT_COMMON_DIR)/$(1).build.log 2>&1 || (cat $(UNIT_COMMON_DIR)/$(1).build.log; exit 1)
	$(UNIT_COMMON_DIR)/$(1)/V$(2) $(UNIT_COMMON_RUN) > $(UNIT_COMMON_DIR)/$(1).log 2>&1 \
	  || (cat $(UNIT_COMMON_DIR)/$(1).log; exit 1)
	grep -H -E "^[0-9]+ passed, 0 failed" $(UNIT_COMMON_DIR)/$(1).log

endef

# Macro tiling elaborated against blackbox stubs: kind, depth, width
define unit_common_macro
	TMPDIR=/tmp yosys -q -l $(UNIT_COMMON_DIR)/macro_$(1)_$(2)x$(3).log -p "read_slang -D WZ_ASAP7_MACROS \
	  $(UNIT_COMMON_STUBS) rtl/common/wz_ram_pkg.sv rtl/common/wz_ram_$(1).sv --top wz_ram_$(1) -G DEPTH=$(2) -G WIDTH=$(3); \
	  hierarchy -check -top wz_ram_$(1); proc; check -assert; stat" > /dev/null
	grep -H -E "^ +[0-9]+ +fake" $(UNIT_COMMON_DIR)/macro_$(1)_$(2)x$(3).log

endef

UNIT_COMMON_SECDED := rtl/wz_lint.vlt $(WZ_PKG) rtl/common/wz_secded_pkg.sv rtl/common/wz_secded_enc.sv \
                      rtl/common/wz_secded_dec.sv rtl/common/wz_parity.sv $(UNIT_COMMON_TB)/wz_secded_tb.sv
UNIT_COMMON_FIFO   := rtl/common/wz_ram_1r1w.sv rtl/common/wz_fifo.sv rtl/common/wz_fifo_ram.sv \
                      rtl/common/wz_fifo_chk.sv $(UNIT_COMMON_TB)/wz_fifo_tb.sv
UNIT_COMMON_FIFO_ECC := rtl/wz_lint.vlt $(WZ_PKG) rtl/common/wz_secded_pkg.sv rtl/common/wz_secded_enc.sv \
                        rtl/common/wz_secded_dec.sv rtl/common/wz_secded_words_enc.sv \
                        rtl/common/wz_secded_words_dec.sv rtl/common/wz_ram_1r1w.sv rtl/common/wz_fifo_ram.sv \
                        rtl/common/wz_fifo_ram_ecc.sv $(UNIT_COMMON_TB)/wz_fifo_ecc_tb.sv

.PHONY: unit-common
unit-common:
	rm -rf $(UNIT_COMMON_DIR)
	mkdir -p $(UNIT_COMMON_DIR)
	$(call unit_common_sim,ram,wz_ram_tb,,rtl/common/wz_ram_sp.sv rtl/common/wz_ram_1r1w.sv $(UNIT_COMMON_TB)/wz_ram_tb.sv)
	$(call unit_common_sim,secded2,wz_secded_tb,-GDATA_W=2,$(UNIT_COMMON_SECDED))
	$(call unit_common_sim,secded32,wz_secded_tb,-GDATA_W=32,$(UNIT_COMMON_SECDED))
	$(call unit_common_sim,secded64,wz_secded_tb,-GDATA_W=64,$(UNIT_COMMON_SECDED))
	$(call unit_common_sim,fifo2,wz_fifo_tb,-GUSE_RAM=0 -GDEPTH=2,$(UNIT_COMMON_FIFO))
	$(call unit_common_sim,fifo5,wz_fifo_tb,-GUSE_RAM=0 -GDEPTH=5,$(UNIT_COMMON_FIFO))
	$(call unit_common_sim,fifo8,wz_fifo_tb,-GUSE_RAM=0 -GDEPTH=8,$(UNIT_COMMON_FIFO))
	$(call unit_common_sim,fifo_ram2,wz_fifo_tb,-GUSE_RAM=1 -GDEPTH=2,$(UNIT_COMMON_FIFO))
	$(call unit_common_sim,fifo_ram3,wz_fifo_tb,-GUSE_RAM=1 -GDEPTH=3,$(UNIT_COMMON_FIFO))
	$(call unit_common_sim,fifo_ram16,wz_fifo_tb,-GUSE_RAM=1 -GDEPTH=16,$(UNIT_COMMON_FIFO))
	$(call unit_common_sim,fifo_ecc,wz_fifo_ecc_tb,,$(UNIT_COMMON_FIFO_ECC))
	$(call unit_common_sim,vote,wz_vote_tb,,rtl/common/wz_ram_1r1w.sv rtl/common/wz_ram_dup.sv \
	  rtl/common/wz_vote_reg.sv $(UNIT_COMMON_TB)/wz_vote_tb.sv)
	$(call unit_common_sim,clocking,wz_clocking_tb,,rtl/common/wz_sync_reset.sv rtl/common/wz_clock_gate.sv \
	  $(UNIT_COMMON_TB)/wz_clocking_tb.sv)
	$(call unit_common_macro,sp,512,576)
	$(call unit_common_macro,sp,32,576)
	$(call unit_common_macro,sp,200,72)
	$(call unit_common_macro,sp,8192,8)
	$(call unit_common_macro,sp,64,50)
	$(call unit_common_macro,1r1w,512,72)
	$(call unit_common_macro,1r1w,64,64)
	$(call unit_common_macro,1r1w,32,40)
	! TMPDIR=/tmp yosys -q -l $(UNIT_COMMON_DIR)/macro_oversize.log -p "read_slang -D WZ_ASAP7_MACROS \
	  $(UNIT_COMMON_STUBS) rtl/common/wz_ram_pkg.sv rtl/common/wz_ram_1r1w.sv --top wz_ram_1r1w -G DEPTH=65536 -G WIDTH=64" > /dev/null 2>&1
	grep -q "needs more than 64 macros" $(UNIT_COMMON_DIR)/macro_oversize.log
	@echo "unit-common: all passed"
