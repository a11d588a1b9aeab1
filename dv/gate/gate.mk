# GATE-LEVEL TEST
# The run is four-state, so every flop and RAM word of the netlist starts
# unknown, and the reset check sees the engine leave its first reset from there.
GATE_TEST ?= smoke
GATE_SEED ?= 11
GATE_TIMEOUT ?= 5400
GATE_DIR := $(BUILD_DIR)/gate
GATE_NETLIST ?= $(BUILD_DIR)/synth/$(TOP).v
GATE_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_SOURCES = rtl/cfg/lam_cfg_default.sv rtl/lam_pkg.sv rtl/slice/lam_lcache_pkg.sv \
  $(GATE_NETLIST) $(GATE_CELL_MODELS) $(SIM_MACRO_MODELS) -F dv/gate/gate.f dv/model/lam_model.c

.PHONY: gate

gate: sim-check
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first" >&2; exit 1; }
	@stale=$$(find rtl -name '*.sv' -newer $(GATE_NETLIST) | head -n 3); \
	  test -z "$$stale" || { echo "gate: the netlist is older than $$stale, run make synth again" >&2; exit 1; }
	@test -n "$(findstring _SEQ_RVT_,$(GATE_CELL_MODELS))" || { echo "gate: no cell models in $(PLATFORM_DIR)/verilog" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	@echo "gate: $(GATE_TEST) on $(GATE_NETLIST), log in $(GATE_DIR)/$(GATE_TEST).log"
	@begin=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(SIM_GATE_RUN) $(SIM_DEFINE_FLAG)LAM_GATE_LEVEL $(GATE_SOURCES) $(SIM_TOP_FLAG) tb $(SIM_SEED_FLAG) $(GATE_SEED) \
	  +test=$(GATE_TEST) +seed=$(GATE_SEED) >$(GATE_DIR)/$(GATE_TEST).log 2>&1; status=$$?; \
	echo "gate: simulator exit $$status after $$(( $$(date +%s) - begin )) s"; \
	log=$(GATE_DIR)/$(GATE_TEST).log; failed=""; \
	test $$status -eq 0 || failed="$$failed exit"; \
	grep -q "^PASS $(GATE_TEST)$$" $$log || failed="$$failed test"; \
	line=$$(grep "^reset from X: [0-9]" $$log); \
	echo "gate: $${line:-reset from X: no report}"; \
	echo "$$line" | awk '{ if (!($$4 > 0 && $$12 > 0 && $$17 == 0)) exit 1 }' || failed="$$failed reset"; \
	grep -E "^(end:|PASS|FAIL)" $$log | sed 's/^/gate: /'; \
	if [ -n "$$failed" ]; then echo "gate: failed:$$failed" >&2; exit 1; fi; \
	echo "gate: passed"
