# SNOOP FILTER UNIT TEST
# The filter testbench runs random lookups, pins, reservations, releases,
# recalls and extent walks against its own model, once with the full 512
# sets and once with the 64 sets of the layout build.

# dv/tests.mk includes this file, so a second -f of it is skipped.
ifndef SFILT_DIR
SFILT_DIR := dv/sfilt
SFILT_OUT ?= $(or $(BUILD_DIR),build)/sfilt
SFILT_SEED ?= $(or $(SEED),1)
SFILT_SETS ?= 512 64
SFILT_CYCLES ?= 60000

.PHONY: sfilt-test

sfilt-test: sim-check
	@set -e; for sets in $(SFILT_SETS); do \
	  mkdir -p $(SFILT_OUT)/sets$$sets; \
	  log=$(SFILT_OUT)/sets$$sets/sim.log; \
	  if $(SIM_RUN) $(SIM_DEFINE_FLAG)SFILT_TB_SETS=$$sets -F $(SFILT_DIR)/sfilt.f \
	      $(SIM_TOP_FLAG) tb_sfilt $(SIM_SEED_FLAG) $(SFILT_SEED) \
	      +cycles=$(SFILT_CYCLES) > $$log 2>&1 \
	    && grep -q "^sfilt: all checks passed" $$log; then \
	    echo "sfilt-test: $$sets sets passed, $$(sed -n 's/^sfilt: \([0-9]*\) checks.*/\1/p' $$log) checks (log $$log)"; \
	  else \
	    tail -n 30 $$log; echo "sfilt-test: $$sets sets failed (log $$log)" >&2; exit 1; \
	  fi; \
	done
endif
