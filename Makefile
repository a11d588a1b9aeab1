# BUILD SETTINGS
TOP := lam_top
BUILD_DIR := build
BUILDS := $(sort $(basename $(notdir $(wildcard rtl/build/*.f))))
BUILD ?= default
SEED ?= 1

ifeq ($(BUILD),all)
TEST_BUILDS := $(BUILDS)
else
TEST_BUILDS := $(BUILD)
endif

.PHONY: help lint elab test coverage model formal mutants synth pnr gate clean

help:
	@echo "make lint                  Verilator and slang on every build in rtl/build"
	@echo "make elab                  synthesis lint of the default and min builds"
	@echo "make test SEED=n BUILD=b   whole suite on one build (default), or with BUILD=all the part of it that CI runs on each build"
	@echo "make test BUILD=all FULL=1 whole suite on every build, as a release runs it"
	@echo "make coverage SEED=n       line, branch and cover-point coverage under Verilator, default build (BUILD=all: every build)"
	@echo "make formal                proofs of the lock table, queues, request buffer, host ports, write slots, BI tracker and pair entries (FULL=1: also the snoop filter)"
	@echo "make mutants               planted one-line faults against their tests and proofs"
	@echo "make model                 model checks of the protocol"
	@echo "make synth                 synthesis and timing of $(TOP) at 333 MHz"
	@echo "make pnr                   layout of one slice with a 64-line cache and a 64-set snoop filter"
	@echo "make gate                  one test and the reset check on the netlist of make synth"
	@echo "make clean                 remove $(BUILD_DIR)/"

# TOOL SETTINGS
include tools/sim.mk
include tools/syn.mk
-include dv/tests.mk
include dv/coverage.mk

# LINT
VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_WAIVERS := rtl/build/verilator_waivers.vlt
# A unique case keeps its default arm, so that codes no item names still
# get a known value.
SLANG_FLAGS := -Wextra -Werror -Wno-case-redundant-default

# The builds are linted side by side, each as a target of its own.
# Verilator's data-flow optimisation took half of every lint run and adds no
# check, because lint's warnings come from the passes before it.
LINT_JOBS ?= $(shell nproc 2>/dev/null || echo 2)
LINT_VERILATOR_FLAGS := --lint-only --quiet -Wall -fno-dfg
LINT_TARGETS := $(addprefix lint-build-,$(BUILDS))

lint:
	@command -v $(VERILATOR) >/dev/null || { echo "lint: $(VERILATOR) not found" >&2; exit 1; }
	@command -v $(SLANG) >/dev/null || { echo "lint: $(SLANG) not found" >&2; exit 1; }
	@test -n "$(BUILDS)" || { echo "lint: no build lists in rtl/build" >&2; exit 1; }
	@$(MAKE) --no-print-directory --output-sync=target -j$(LINT_JOBS) $(LINT_TARGETS)

.PHONY: $(LINT_TARGETS)
$(LINT_TARGETS): lint-build-%:
	@echo "lint: $*"
	@$(VERILATOR) $(LINT_VERILATOR_FLAGS) --top-module $(TOP) --Mdir $(BUILD_DIR)/lint/$* $(VERILATOR_WAIVERS) -F rtl/build/$*.f
	@$(SLANG) $(SLANG_FLAGS) --top $(TOP) -q -F rtl/build/$*.f

# TEST
test: sim-check
	@test -f dv/tests.mk || { echo "test: dv/tests.mk is missing, so no test can run" >&2; exit 1; }
	@for build in $(TEST_BUILDS); do \
	  test -f rtl/build/$$build.f || { echo "test: no build named $$build" >&2; exit 1; }; \
	done
	@$(MAKE) --no-print-directory dv-test BUILD=$(BUILD) SEED=$(SEED)

# MODEL CHECKS
model:
	$(MAKE) -C model

# FORMAL
# Each task is named unit:task and runs formal/unit.sby. Every task must end
# in PASS: a proof by induction, a bounded check to its full depth, or every
# cover reached.
FORMAL_TASKS := \
  lam_lock:prove_skewed lam_lock:prove_one_row lam_lock:cover_skewed lam_lock:cover_one_row \
  lam_lock:prove_holders lam_lock:cover_holders \
  lam_lock_mfifo:prove_two_ports lam_lock_mfifo:prove_four_ports lam_lock_mfifo:prove_free_list \
  lam_lock_mfifo:cover_two_ports lam_lock_mfifo:cover_four_ports lam_lock_mfifo:cover_free_list \
  lam_rbuf:prove lam_rbuf:cover \
  lam_hport:prove_tags lam_hport:prove_flush lam_hport:cover_tags lam_hport:cover_flush \
  lam_mreq_wr:prove lam_mreq_wr:bound lam_mreq_wr:cover \
  lam_bi_trk:prove_small lam_bi_trk:prove_odd lam_bi_trk:prove_eight lam_bi_trk:prove_wide_count \
  lam_bi_trk:cover_small \
  lam_pair:prove lam_pair:prove_full lam_pair:cover \
  lam_pair_park:prove lam_pair_park:cover lam_sarb:prove lam_sarb:cover \
  lam_lcache_issue:prove lam_lcache_issue:cover lam_lcache_pipe:prove lam_lcache_pipe:cover \
  lam_alu:prove lam_alu:cover lam_lcache_retire:prove lam_lcache_retire:cover \
  lam_rbuf_pair:prove lam_rbuf_pair:cover

# The snoop filter tasks take about 10 minutes of processor time together,
# so CI leaves them to FULL=1, which every release runs.
FORMAL_FULL_TASKS := lam_sfilt:prove lam_sfilt:cover
ifeq ($(FULL),1)
FORMAL_TASKS += $(FORMAL_FULL_TASKS)
endif

# The tasks run side by side, as many at once as nproc reports cores. Each
# is a target named unit.task, because make would read a colon as a rule.
FORMAL_JOBS ?= $(shell nproc 2>/dev/null || echo 2)
FORMAL_TARGETS := $(addprefix formal-task-,$(subst :,.,$(FORMAL_TASKS)))

formal:
	@command -v sby >/dev/null || { echo "formal: sby not found" >&2; exit 1; }
	@mkdir -p $(BUILD_DIR)/formal
	@$(MAKE) --no-print-directory --output-sync=target -j$(FORMAL_JOBS) $(FORMAL_TARGETS)

.PHONY: $(FORMAL_TARGETS)
$(FORMAL_TARGETS): formal-task-%:
	@unit=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	log=$(BUILD_DIR)/formal/$${unit}_$$task.log; \
	sby -f -d $(BUILD_DIR)/formal/$${unit}_$$task formal/$$unit.sby $$task > $$log 2>&1; \
	status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" $$log; then \
	  tail -n 20 $$log >&2; echo "formal: $$unit:$$task did not pass, see $$log" >&2; exit 1; \
	fi; \
	echo "formal: $$unit:$$task passed in $$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log) s"

# MUTANTS
mutants: sim-check
	@SEED=$(SEED) dv/mutants/run.sh

# LAYOUT
include tools/pnr.mk

# GATE LEVEL
include dv/gate/gate.mk

clean:
	rm -rf $(BUILD_DIR)
