# =============================================================================
# unit.mk : Depth cache unit testbench
# =============================================================================

BUILD_DIR ?= build
CACHE_DIR := $(BUILD_DIR)/unit-cache

# test:seed pairs on the 64 KB build, then a shorter list on the 32 KB and 16 KB builds
CACHE_RUNS  ?= smoke:1 raw:1 evict:1 evict:2 random:1 random:2 random:3 ecc:1 ecc:12 poison:1 poison:2 reset:1 reset:2 \
               inval:1 wbdepth:1 wberror:1 wberror:2 clear:1 clear:2 abortinv:1 abortinv:2 seqwrap:1 \
               protect:1 protect:2 lockpool:1 lockpool:2
CACHE_RUNS  += queueflip:1 queueflip:2
CACHE_RUNS  += waitpoison:1 waitpoison:2
CACHE_RUNS  += pwait:1 pwait:2 pfill:1 pfill:2
CACHE_RUNS  += dirtyflip:1 dirtyflip:2
CACHE_RUNS  += encfirst:1
CACHE_RUNS  += lead:1 lead:2
CACHE_RUNS  += queuefull:1 queuefull:2 wbufctl:1
CACHE_RUNS  += protectq:1 protectq:2
CACHE_RUNS  += noaccess:1 noaccess:2 noevict:1 noevict:2 cullpend:1 cullpend:2
CACHE_SMALL ?= random:4 evict:3 reset:3 poison:3 wbdepth:2 clear:3 noevict:3
CACHE_BUILDS ?= 64 32 16

CACHE_SRC := rtl/wz_lint.vlt rtl/wz_pkg.sv rtl/common/wz_ram_pkg.sv rtl/common/wz_secded_pkg.sv rtl/common/wz_parity.sv \
             rtl/common/wz_secded_enc.sv rtl/common/wz_secded_dec.sv rtl/common/wz_secded_words_enc.sv \
             rtl/common/wz_secded_words_dec.sv rtl/common/wz_ram_sp.sv \
             rtl/common/wz_ram_1r1w.sv rtl/common/wz_ram_dup.sv rtl/common/wz_fifo.sv rtl/common/wz_fifo_ram.sv \
             rtl/common/wz_fifo_chk.sv \
             $(shell cat rtl/codec/wz_codec.f rtl/codec/wz_codec_chk.f) \
             $(shell cat rtl/cache/wz_cache.f rtl/cache/wz_cache_chk.f) \
             dv/unit/cache/wz_dc_tb_pkg.sv dv/unit/cache/wz_dc_tb_mem.sv \
             dv/unit/cache/wz_dc_tb_ttab.sv dv/unit/cache/wz_dc_tb_stage.sv dv/unit/cache/wz_dc_tb.sv

CACHE_VFLAGS := --binary --timing --assert --top-module wz_dc_tb -Wno-fatal -Wno-lint -Wno-style \
                --x-initial unique --x-assign unique --build-jobs 2 -O2 --timescale 1ns/100ps

# Run one test of one build and require the pass line: build directory, test, seed.
# A failing run marks the target failed and the later runs still go, so that a run
# listed as a known issue hides no other run.
define cache_run
	@echo "unit-cache: $(1) $(2) seed $(3)"
	@$(CACHE_DIR)/$(1)/Vwz_dc_tb +verilator+rand+reset+2 +verilator+seed+$(3) +test=$(2) +seed=$(3) \
	  > $(CACHE_DIR)/$(1)/$(2)_$(3).log 2>&1 || true
	@if grep -q "wz_dc_tb: PASSED" $(CACHE_DIR)/$(1)/$(2)_$(3).log; then \
	  echo "RESULT PASS cache.$(1).$(2).$(3)"; else tail -40 $(CACHE_DIR)/$(1)/$(2)_$(3).log; \
	  echo "RESULT FAIL cache.$(1).$(2).$(3)"; touch $(CACHE_DIR)/failed; fi

endef

.PHONY: unit-cache
unit-cache: $(foreach k,$(CACHE_BUILDS),$(CACHE_DIR)/kb$(k)/Vwz_dc_tb)
	@rm -f $(CACHE_DIR)/failed
	$(if $(filter 64,$(CACHE_BUILDS)),$(foreach r,$(CACHE_RUNS),$(call cache_run,kb64,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))))))
	$(foreach k,$(addprefix kb,$(filter-out 64,$(CACHE_BUILDS))),$(foreach r,$(CACHE_SMALL),$(call cache_run,$(k),$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))))))
	@if [ -e $(CACHE_DIR)/failed ]; then echo "unit-cache: FAIL"; exit 1; fi
	@echo "unit-cache: PASS"

$(CACHE_DIR)/kb%/Vwz_dc_tb: $(CACHE_SRC) dv/unit/cache/unit.mk
	@mkdir -p $(CACHE_DIR)/kb$*
	verilator $(CACHE_VFLAGS) -GDCACHE_KB=$* -Mdir $(CACHE_DIR)/kb$* $(CACHE_SRC) \
	  > $(CACHE_DIR)/kb$*/build.log 2>&1 || { tail -40 $(CACHE_DIR)/kb$*/build.log; exit 1; }
