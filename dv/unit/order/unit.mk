# =============================================================================
# unit.mk : Ordering tracker unit testbench
# =============================================================================

BUILD_DIR ?= build
ORDER_DIR := $(BUILD_DIR)/unit-order
ORDER_SEEDS ?= 1 2 3
ORDER_SIZES ?= 64 512
# The large build costs about fourteen times as much per cycle, so it runs half the traffic
ORDER_LARGE_PCT ?= 50

ORDER_SRC := rtl/wz_lint.vlt rtl/wz_pkg.sv rtl/common/wz_parity.sv rtl/common/wz_fifo.sv rtl/common/wz_fifo_ram.sv \
             rtl/common/wz_ram_1r1w.sv rtl/common/wz_fifo_chk.sv \
             $(shell cat rtl/order/wz_order.f rtl/order/wz_order_chk.f) dv/unit/order/wz_order_tb.sv

ORDER_VFLAGS := --binary --timing --assert --top-module wz_order_tb -Wno-fatal -Wno-lint -Wno-style \
                --x-initial unique --x-assign unique --build-jobs 2 -O2

.PHONY: unit-order
unit-order: $(foreach q,$(ORDER_SIZES),$(ORDER_DIR)/q$(q)/Vwz_order_tb)
	@set -e; for q in $(ORDER_SIZES); do for s in $(ORDER_SEEDS); do \
	  echo "unit-order: QUADS_IN_FLIGHT $$q seed $$s"; \
	  pct=100; if [ $$q -gt 64 ]; then pct=$(ORDER_LARGE_PCT); fi; \
	  $(ORDER_DIR)/q$$q/Vwz_order_tb +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s +packet_pct=$$pct \
	    > $(ORDER_DIR)/q$$q/seed$$s.log 2>&1 || true; \
	  grep -q "wz_order_tb: PASS" $(ORDER_DIR)/q$$q/seed$$s.log || \
	    { tail -30 $(ORDER_DIR)/q$$q/seed$$s.log; echo "RESULT FAIL order.q$$q.seed$$s"; exit 1; }; \
	  echo "RESULT PASS order.q$$q.seed$$s"; \
	done; done; echo "unit-order: PASS"

$(ORDER_DIR)/q%/Vwz_order_tb: $(ORDER_SRC) dv/unit/order/unit.mk
	@mkdir -p $(ORDER_DIR)/q$*
	verilator $(ORDER_VFLAGS) -GQUADS_IN_FLIGHT=$* -Mdir $(ORDER_DIR)/q$* $(ORDER_SRC) \
	  > $(ORDER_DIR)/q$*/build.log 2>&1 || { tail -30 $(ORDER_DIR)/q$*/build.log; exit 1; }
