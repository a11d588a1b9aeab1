# COVERAGE SETTINGS
# Line, branch and cover-point coverage of the RTL under Verilator, with every
# assertion on. Each build compiles once, its tests run side by side, and the
# counts of every run are merged before the report.
COV_OUT := build/coverage
COV_VERILATOR ?= verilator
COV_MERGE ?= verilator_coverage
COV_CC ?= cc
# The default build alone is measured unless BUILD=all asks for every
# build, or BUILD names one other build to measure alone. The default build
# reaches every bin, and the minimal build added no covered line or branch to
# it. All builds together cover a few lines more.
COV_BUILDS := $(if $(filter all,$(BUILD)),$(DV_ALL_BUILDS),$(or $(BUILD),default))
COV_UNKNOWN := $(filter-out $(DV_ALL_BUILDS),$(COV_BUILDS))
COV_JOBS ?= $(DV_JOBS)
COV_TIMEOUT ?= $(DV_TIMEOUT)
COV_EXCLUSIONS := dv/coverage_exclusions.txt
COV_CONFIG := dv/coverage.vlt
COV_POINTS := dv/coverage.f

COV_SOURCES := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/build/*.f dv/tb.f dv/tb/* dv/tests/*.sv \
  dv/tests/*.svh dv/model/lam_model.* dv/model/*.svh) $(COV_CONFIG) $(COV_POINTS)

COV_FLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user \
  --timescale 1ns/1ps -Wno-lint -Wno-style --top-module tb -o vtb

# The generated C++ is about 80 MB a build, and its compile is most of the
# time of make coverage. Verilator's 400 or so files are joined into about
# thirty, because each file took a second to load the 130 MB precompiled
# header and two more to instantiate the same templates. Long functions are
# split, since the compiler's alias analysis grows faster than their length.
COV_SPLIT := --output-split 100000 --output-split-cfuncs 3000 --output-groups 8

# The code that runs every cycle is compiled at -O1, because at -O0 a test
# runs about thirty times slower, and the set-up code, two fifths of the
# total, stays at -O0. The value numbering, dead store and points-to passes
# are left out of -O1, which cuts its compile time by a fifth and made no
# difference we could measure to the run time of the tests we timed.
COV_CXX_OPT := OPT_FAST="-O1 -fno-tree-fre -fno-tree-dse -fno-tree-pta" OPT_SLOW=-O0 OPT_GLOBAL=-O1

# The default build runs the whole list, and so does a build measured alone.
# Under BUILD=all the option builds run their subset.
COV_TESTS = $(if $(filter default,$(1))$(filter-out all,$(BUILD)),$(DV_TESTS),$(DV_OPTION_TESTS))
COV_RUNS := $(foreach b,$(COV_BUILDS),$(patsubst %,$(COV_OUT)/$(b)/%.result,$(call COV_TESTS,$(b))))
COV_BINARIES := $(foreach b,$(COV_BUILDS),$(COV_OUT)/$(b)/obj/vtb)

.PHONY: coverage coverage-check coverage-runs

coverage: coverage-check
	@rm -f $(COV_OUT)/*/*.result $(COV_OUT)/*/*.dat
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(COV_JOBS) coverage-runs SEED=$(SEED) || true; \
	python3 -B dv/coverage_report.py --out $(COV_OUT) --exclusions $(COV_EXCLUSIONS) --known $(DV_KNOWN) --seed $(SEED) \
	  --points $(COV_POINTS) --builds "$(COV_BUILDS)" --merge $(COV_MERGE) --seconds $$(($$(date +%s) - begin)) $(COV_RUNS)

coverage-check:
	@$(if $(COV_UNKNOWN),echo "coverage: no build named $(COV_UNKNOWN) in DV_ALL_BUILDS of dv/tests.mk" >&2; exit 1)
	@command -v $(COV_VERILATOR) >/dev/null || { echo "coverage: $(COV_VERILATOR) not found" >&2; exit 1; }
	@command -v $(COV_MERGE) >/dev/null || { echo "coverage: $(COV_MERGE) not found" >&2; exit 1; }
	@test -f dv/tests.mk || { echo "coverage: dv/tests.mk is missing" >&2; exit 1; }
	@test -f $(COV_EXCLUSIONS) || { echo "coverage: $(COV_EXCLUSIONS) is missing" >&2; exit 1; }

# The builds are listed first so that they start before any test.
coverage-runs: $(COV_BINARIES) $(COV_RUNS)

# BUILDS
# Verilation writes the makefile, and the C++ compile then runs as a sub-make,
# so that the builds share the job slots of the top-level make.
define COV_BUILD_RULES
$(COV_OUT)/$(1)/obj/vtb: $(COV_SOURCES)
	@mkdir -p $(COV_OUT)/$(1)
	@echo "coverage: building $(1)"
	@$(COV_CC) -O2 -std=c99 -c $$$$($(COV_VERILATOR) --getenv VERILATOR_ROOT | sed 's|.*|-I&/include -I&/include/vltstd|') \
	  dv/model/lam_model.c -o $(COV_OUT)/$(1)/lam_model.o > $(COV_OUT)/$(1)/build.log 2>&1 \
	  && $(COV_VERILATOR) $(COV_FLAGS) $(COV_SPLIT) $(COV_CONFIG) -F rtl/build/$(1).f -F dv/tb.f -F $(COV_POINTS) \
	     $(abspath $(COV_OUT)/$(1)/lam_model.o) --Mdir $(COV_OUT)/$(1)/obj >> $(COV_OUT)/$(1)/build.log 2>&1 \
	  && $$(MAKE) --no-print-directory -C $(COV_OUT)/$(1)/obj -f Vtb.mk $(COV_CXX_OPT) >> $(COV_OUT)/$(1)/build.log 2>&1 \
	  || { tail -n 20 $(COV_OUT)/$(1)/build.log >&2; echo "coverage: build $(1) failed, see $(COV_OUT)/$(1)/build.log" >&2; exit 1; }

$(COV_OUT)/$(1)/%.result: $(COV_OUT)/$(1)/obj/vtb
	@begin=$$$$(date +%s); rm -f $(COV_OUT)/$(1)/$$*.dat; \
	if timeout $(COV_TIMEOUT) $(COV_OUT)/$(1)/obj/vtb +test=$$* +seed=$(SEED) \
	     +verilator+seed+$(SEED) +verilator+coverage+file+$(COV_OUT)/$(1)/$$*.dat > $(COV_OUT)/$(1)/$$*.log 2>&1 \
	   && grep -q "^PASS $$*\$$$$" $(COV_OUT)/$(1)/$$*.log && test -s $(COV_OUT)/$(1)/$$*.dat; then \
	  echo "PASS $$$$(($$$$(date +%s) - begin))" > $$@; \
	else \
	  echo "FAIL $$$$(($$$$(date +%s) - begin))" > $$@; \
	fi
endef

$(foreach b,$(COV_BUILDS),$(eval $(call COV_BUILD_RULES,$(b))))
