BUILD ?= build
FORMAL_DIR = $(abspath $(BUILD))/formal
FORMAL_SBY := $(sort $(wildcard dv/formal/*.sby))
FORMAL_NAMES := $(basename $(notdir $(FORMAL_SBY)))
FORMAL_TIMEOUT ?= 540

.PHONY: formal

# every proof runs at once, and a proof that is not decided within the timeout fails
formal:
	@mkdir -p $(FORMAL_DIR)
	@for name in $(FORMAL_NAMES); do \
	  ( start=$$(date +%s); \
	    cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$name $$name.sby \
	      > $(FORMAL_DIR)/$$name.log 2>&1; \
	    echo "$$? $$(($$(date +%s) - start))" > $(FORMAL_DIR)/$$name.result ) & \
	done; \
	wait; \
	pass=0; fail=0; \
	for name in $(FORMAL_NAMES); do \
	  read rc seconds < $(FORMAL_DIR)/$$name.result; \
	  if [ "$$rc" = 0 ] && grep -q 'DONE (PASS' $(FORMAL_DIR)/$$name.log; then \
	    pass=$$((pass + 1)); echo "$$name: PASS ($$seconds s)"; \
	  else \
	    fail=$$((fail + 1)); \
	    if [ "$$rc" = 124 ]; then why="timed out"; \
	    else why=$$(grep -m1 -o 'DONE ([A-Z]*' $(FORMAL_DIR)/$$name.log | cut -c7- || true); fi; \
	    echo "$$name: FAIL ($${why:-no result}, $$seconds s, see $(FORMAL_DIR)/$$name.log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]
