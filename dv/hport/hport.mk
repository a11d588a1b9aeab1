# HOST PORT PAIR UNIT TEST
# Eight host ports and the slice arbiter against two model slices: matched
# and failed pairs, tag reuse behind a pair, a waiting first half, a FLUSH
# with pair set, no free pair entry, and a random mix for the arbiter's
# wait bounds.

# dv/tests.mk includes this file, so a second -f of it is skipped.
ifndef HPORT_DIR
HPORT_DIR := dv/hport
HPORT_OUT ?= $(or $(BUILD_DIR),build)/hport
HPORT_SEED ?= $(or $(SEED),1)

.PHONY: hport-pair-test

hport-pair-test: sim-check
	@mkdir -p $(HPORT_OUT)
	@log=$(HPORT_OUT)/sim.log; \
	if $(SIM_RUN) -F $(HPORT_DIR)/hport.f $(SIM_TOP_FLAG) tb_hport_pair $(SIM_SEED_FLAG) $(HPORT_SEED) \
	    > $$log 2>&1 && grep -q "^hport_pair: passed" $$log; then \
	  echo "hport-pair-test: passed, $$(sed -n 's/^hport_pair: \([0-9]*\) checks.*/\1/p' $$log) checks (log $$log)"; \
	else \
	  tail -n 30 $$log; echo "hport-pair-test: failed (log $$log)" >&2; exit 1; \
	fi
endif
