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

# Sample ceiling and seed of each run (msaa:seed)
UNIT_CODEC_RUNS   ?= 8:1 8:2 2:3
UNIT_CODEC_DEPS   := rtl/wz_lint.vlt rtl/wz_pkg.sv $(shell cat rtl/common/wz_common.f rtl/codec/wz_codec.f \
                     rtl/codec/wz_codec_chk.f) dv/unit/codec/wz_codec_tb.sv dv/unit/codec/unit.mk

# Per run of sample ceiling and seed: vectors, simulation, reference check, and two verdict
# lines, one for the results and one for the rates against two lines per clock. A failing
# run marks the target failed and the later runs still go.
define unit_codec_run
	@run=$(UNIT_CODEC_DIR)/msaa$(1)_seed$(2); name=codec.msaa$(1).seed$(2); rate=codec_rate.msaa$(1).seed$(2); \
	status=0; \
	python3 $(UNIT_CODEC_MODEL) gen $$run.vectors $(2) $(1) || status=1; \
	$(UNIT_CODEC_DIR)/msaa$(1)/Vwz_codec_tb +verilator+rand+reset+2 +seed=$(2) \
	  +vectors=$$run.vectors +results=$$run.results > $$run.sim.log 2>&1 || status=1; \
	grep -H -E "^encoder|^decoder" $$run.sim.log; \
	grep -E "^FAIL|%Error|^[0-9]+ passed, [0-9]+ failed" $$run.sim.log | head -40; \
	grep -q -E "^[0-9]+ passed, 0 failed" $$run.sim.log || status=1; \
	python3 $(UNIT_CODEC_MODEL) check $$run.vectors $$run.results > $$run.model.log 2>&1 || status=1; \
	grep -H -E "^ratio" $$run.model.log; \
	grep -E "FAIL|^[0-9]+ passed, [0-9]+ failed" $$run.model.log | head -40; \
	grep -q -E "^[0-9]+ passed, 0 failed" $$run.model.log || status=1; \
	if [ $$status -eq 0 ]; then echo "RESULT PASS $$name"; \
	else echo "RESULT FAIL $$name"; touch $(UNIT_CODEC_DIR)/failed; fi; \
	grep -E "^RATE MISSED|^rates:" $$run.sim.log; \
	if grep -q -E "^rates: [1-9][0-9]* met, 0 missed" $$run.sim.log; then echo "RESULT PASS $$rate"; \
	else echo "RESULT FAIL $$rate"; touch $(UNIT_CODEC_DIR)/failed; fi

endef

.PHONY: unit-codec lint-codec
unit-codec: $(sort $(foreach r,$(UNIT_CODEC_RUNS),$(UNIT_CODEC_DIR)/msaa$(word 1,$(subst :, ,$(r)))/Vwz_codec_tb))
	@rm -f $(UNIT_CODEC_DIR)/failed
	$(foreach r,$(UNIT_CODEC_RUNS),$(call unit_codec_run,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r)))))
	@if [ -e $(UNIT_CODEC_DIR)/failed ]; then echo "unit-codec: FAIL"; exit 1; fi
	@echo "unit-codec: all passed"

$(UNIT_CODEC_DIR)/msaa%/Vwz_codec_tb: $(UNIT_CODEC_DEPS)
	rm -rf $(UNIT_CODEC_DIR)/msaa$*
	mkdir -p $(UNIT_CODEC_DIR)
	verilator $(UNIT_CODEC_VFLAGS) --top-module wz_codec_tb -GMSAA_MAX=$* -Mdir $(UNIT_CODEC_DIR)/msaa$* \
	  $(UNIT_CODEC_SRC) > $(UNIT_CODEC_DIR)/msaa$*.build.log 2>&1 || (cat $(UNIT_CODEC_DIR)/msaa$*.build.log; exit 1)

# The codec is not yet instantiated in wz_top, so it is linted alone at every sample ceiling and
# elaborated in Yosys
lint-codec:
	for msaa in 1 2 4 8; do \
	  verilator --lint-only -Wall --top-module wz_codec -GMSAA_MAX=$$msaa rtl/wz_lint.vlt rtl/wz_pkg.sv \
	    -f rtl/common/wz_common.f -f rtl/codec/wz_codec.f || exit 1; \
	  slang --top wz_codec -GMSAA_MAX=$$msaa rtl/wz_pkg.sv -f rtl/common/wz_common.f -f rtl/codec/wz_codec.f \
	    -q --error-limit 20 || exit 1; \
	done
	verilator --lint-only -Wall --assert --top-module wz_codec rtl/wz_lint.vlt rtl/wz_pkg.sv \
	  -f rtl/common/wz_common.f -f rtl/codec/wz_codec.f -f rtl/codec/wz_codec_chk.f
	mkdir -p $(BUILD_DIR)/lint-codec
	TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/lint-codec/elab.log -p "read_slang --top wz_codec -f rtl/common/wz_common.f \
	  rtl/wz_pkg.sv -f rtl/codec/wz_codec.f; hierarchy -check -top wz_codec; proc; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; flatten; opt_clean; scc -expect 0" \
	  > /dev/null
	grep -q "Found and expected 0 SCCs" $(BUILD_DIR)/lint-codec/elab.log
	@echo "lint-codec: clean, no latch and no combinational loop"
	@echo "RESULT PASS lint.codec"
