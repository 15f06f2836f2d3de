# =============================================================================
# formal.mk : Ordering tracker hazard table proof
# =============================================================================

BUILD_DIR ?= build
FORMAL_ORDER_DIR := $(abspath $(BUILD_DIR))/formal-order

# File paths in the .sby file are relative to formal/order
.PHONY: formal-order
formal-order:
	@mkdir -p $(FORMAL_ORDER_DIR)
	cd formal/order && TMPDIR=/tmp sby -f -d $(FORMAL_ORDER_DIR)/hazard wz_order_hazard.sby \
	  > $(FORMAL_ORDER_DIR)/hazard.log 2>&1 || { tail -20 $(FORMAL_ORDER_DIR)/hazard.log; exit 1; }
	@grep -q "DONE (PASS" $(FORMAL_ORDER_DIR)/hazard.log || { tail -20 $(FORMAL_ORDER_DIR)/hazard.log; exit 1; }
	@echo "formal-order: PASS"
