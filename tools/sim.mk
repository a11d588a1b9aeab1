# SIMULATOR
# The testbench make include runs its tests through these variables, so that
# only this file names the simulator.
SIM := poppy
SIM_PIN := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/sim_pin.sh
# One thread a run, since make runs the tests side by side, and one core a
# run while a core is free.
SIM_RUN = $(SIM_PIN) $(SIM) sim --threads 1 --build-threads 1
SIM_TOP_FLAG := --top
SIM_SEED_FLAG := --seed
SIM_DEFINE_FLAG := +define+

# Behavioral models of the ASAP7 macros, for gate-level runs only.
SIM_MACRO_MODELS := $(wildcard syn/models/*.sv)

.PHONY: sim-check

sim-check:
	@command -v $(SIM) >/dev/null || { echo "simulator $(SIM) not found" >&2; exit 1; }

# Random two-state start of one module's flops: $(1) seed, $(2) module.
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

# Gate-level runs check function only, so the cell models' timing is off.
GATE_THREADS ?= 2
SIM_GATE_RUN = $(SIM) sim --threads $(GATE_THREADS) --build-threads $(GATE_THREADS) -nospecify
