# BI TRACKER UNIT TEST
# The tracker testbench runs its phases once for each seed in BITRK_SEEDS,
# one log per seed.

# dv/tests.mk includes this file, so a second -f of it is skipped.
ifndef BITRK_DIR
BITRK_DIR := dv/bitrk
BITRK_OUT ?= $(or $(BUILD_DIR),build)/bitrk
BITRK_SEEDS ?= 1 2 3
BITRK_ITEMS ?= 3000

.PHONY: bitrk-test

bitrk-test: sim-check
	@set -e; for seed in $(BITRK_SEEDS); do \
	  mkdir -p $(BITRK_OUT)/seed$$seed; \
	  log=$(BITRK_OUT)/seed$$seed/sim.log; \
	  if $(SIM_RUN) -F $(BITRK_DIR)/bitrk.f $(SIM_TOP_FLAG) tb_bi_trk $(SIM_SEED_FLAG) $$seed \
	      +items=$(BITRK_ITEMS) > $$log 2>&1 \
	    && grep -q "^bitrk: passed" $$log; then \
	    echo "bitrk-test: seed $$seed passed, $$(grep -c '^bitrk: phase' $$log) phases (log $$log)"; \
	  else \
	    tail -n 20 $$log; echo "bitrk-test: seed $$seed failed (log $$log)" >&2; exit 1; \
	  fi; \
	done
endif
