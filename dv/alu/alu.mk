# ALU UNIT TEST
# The ALU testbench runs random integer ops and the generated FP tables on
# each build in TEST_BUILDS, one log per build.
ALU_DIR := dv/alu
ALU_CASES := dv/tests/cases
ALU_OUT ?= $(or $(BUILD_DIR),build)/alu
ALU_SEED ?= $(or $(SEED),1)
ALU_BUILDS ?= $(or $(TEST_BUILDS),default)
ALU_INT_ITEMS ?= 20000

.PHONY: alu-test

alu-test: sim-check
	@set -e; for build in $(ALU_BUILDS); do \
	  test -f rtl/cfg/lam_cfg_$$build.sv || { echo "alu-test: no build named $$build" >&2; exit 1; }; \
	  mkdir -p $(ALU_OUT)/$$build; \
	  log=$(ALU_OUT)/$$build/sim.log; \
	  if $(SIM_RUN) rtl/cfg/lam_cfg_$$build.sv -F $(ALU_DIR)/alu.f \
	      $(SIM_TOP_FLAG) tb_alu $(SIM_SEED_FLAG) $(ALU_SEED) \
	      +cases=$(ALU_CASES) +int_items=$(ALU_INT_ITEMS) > $$log 2>&1 \
	    && grep -q "^alu: all vectors passed" $$log; then \
	    echo "alu-test: $$build passed, $$(grep -c '^alu: [0-9]* vectors' $$log) groups (log $$log)"; \
	  else \
	    tail -n 20 $$log; echo "alu-test: $$build failed (log $$log)" >&2; exit 1; \
	  fi; \
	done
