# =============================================================================
# Makefile : Builds and runs the Murphi protocol models
# =============================================================================

BUILD_DIR ?= /work/build/model
RUMUR     ?= rumur
CC        ?= cc
CFLAGS    ?= -O2 -mcx16
THREADS   ?= 1

# Runs, each a model with some of its size constants replaced
RUNS := lifecycle_order lifecycle_units lifecycle_poison lifecycle_clear lifecycle_commit \
        tracker_two_slots tracker_three_slots

lifecycle_order_MODEL     := wz_cache_lifecycle.m
lifecycle_order_SET       := NUM_PACKETS=2 NUM_ITEMS=2 UNIT_TILES=1 NUM_MISS=1
lifecycle_units_MODEL     := wz_cache_lifecycle.m
lifecycle_units_SET       := NUM_PACKETS=2 NUM_ITEMS=2 UNIT_TILES=2 NUM_MISS=2 LOW_VALUE=1
lifecycle_poison_MODEL    := wz_cache_lifecycle.m
lifecycle_poison_SET      := NUM_PACKETS=2 NUM_ITEMS=2 NUM_ERRORS=1 START_TILES=0 LOW_VALUE=1
lifecycle_clear_MODEL     := wz_cache_lifecycle.m
lifecycle_clear_SET       := NUM_PACKETS=1 NUM_ITEMS=2 NUM_CLEARS=1 NUM_ERRORS=1
lifecycle_commit_MODEL    := wz_cache_lifecycle.m
lifecycle_commit_SET      := NUM_PACKETS=2 NUM_ITEMS=3 NUM_COMMITS=1 START_TILES=0 LOW_VALUE=1
tracker_two_slots_MODEL   := wz_order_tracker.m
tracker_two_slots_SET     := NUM_SLOTS=2 RING_SIZE=3
tracker_three_slots_MODEL := wz_order_tracker.m
tracker_three_slots_SET   := NUM_SLOTS=3 RING_SIZE=3

.PHONY: all $(addprefix run-,$(RUNS))

all: $(addprefix run-,$(RUNS))

$(BUILD_DIR):
	mkdir -p $@

# Model source with its sizes, then verifier C, then verifier
define run_rules
$(BUILD_DIR)/$(1).m: $($(1)_MODEL) Makefile | $(BUILD_DIR)
	cp $($(1)_MODEL) $$@.tmp
	for setting in $($(1)_SET); do \
	  name=$$$${setting%%=*}; \
	  value=$$$${setting#*=}; \
	  grep -q "^  $$$$name *: [0-9]*;" $$@.tmp || { echo "$(1): no constant $$$$name"; exit 1; }; \
	  sed -i "s/^\(  $$$$name *: \)[0-9]*;/\1$$$$value;/" $$@.tmp; \
	done
	mv $$@.tmp $$@

$(BUILD_DIR)/$(1).c: $(BUILD_DIR)/$(1).m
	$(RUMUR) --threads $(THREADS) --output $$@ $$<

$(BUILD_DIR)/$(1): $(BUILD_DIR)/$(1).c
	$(CC) $(CFLAGS) -o $$@ $$< -lpthread

run-$(1): $(BUILD_DIR)/$(1)
	@echo "model $(1): $($(1)_SET)"
	@start=$$$$(date +%s); \
	  $(BUILD_DIR)/$(1) > $(BUILD_DIR)/$(1).log 2>&1; \
	  status=$$$$?; \
	  end=$$$$(date +%s); \
	  grep -E "^[[:space:]]*[0-9]+ states, .* rules fired" $(BUILD_DIR)/$(1).log | sed 's/^[[:space:]]*/  /'; \
	  echo "  $$$$(grep -c 'cover .* hit [0-9]* times' $(BUILD_DIR)/$(1).log) covers hit"; \
	  echo "  wall time $$$$((end - start)) s, log $(BUILD_DIR)/$(1).log"; \
	  if [ $$$$status -ne 0 ] || ! grep -q "No error found" $(BUILD_DIR)/$(1).log; then \
	    grep -A4 "error trace for" $(BUILD_DIR)/$(1).log; \
	    echo "model $(1): FAILED"; \
	    exit 1; \
	  fi
	@echo "model $(1): passed"
endef

$(foreach run,$(RUNS),$(eval $(call run_rules,$(run))))
