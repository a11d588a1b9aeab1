# DATA PIPELINE UNIT TEST
# The pipeline, ALU and retirement of one slice take slots of pair halves
# straight from the testbench: probes, answers and applied final slots, with
# ECC errors planted in the cache RAM.

# dv/tests.mk includes this file, so a second -f of it is skipped.
ifndef PIPE_DIR
PIPE_DIR := dv/pipe
PIPE_OUT ?= $(or $(BUILD_DIR),build)/pipe

.PHONY: pipe-test

pipe-test: sim-check
	@mkdir -p $(PIPE_OUT)
	@log=$(PIPE_OUT)/sim.log; \
	if $(SIM_RUN) -F $(PIPE_DIR)/pipe.f $(SIM_TOP_FLAG) tb_pipe > $$log 2>&1 \
	  && grep -q "^pipe: all checks passed" $$log; then \
	  echo "pipe-test: passed, $$(sed -n 's/^pipe: \([0-9]*\) checks.*/\1/p' $$log) checks (log $$log)"; \
	else \
	  tail -n 30 $$log; echo "pipe-test: failed (log $$log)" >&2; exit 1; \
	fi
endif
