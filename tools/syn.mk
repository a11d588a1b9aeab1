# SYNTHESIS TOOL
SYN := gatesyn
SYN_DIR := tools

.PHONY: syn-check

syn-check:
	@command -v $(SYN) >/dev/null || { echo "synthesis tool $(SYN) not found" >&2; exit 1; }

# ELABORATION CHECK
# Latches, combinational loops, undriven and multiply driven nets are refused.
ELAB_BUILDS := default min
ELAB_DIR := $(BUILD_DIR)/elab

elab: syn-check
	@set -e; for build in $(ELAB_BUILDS); do \
	  echo "elab: $$build"; \
	  mkdir -p $(ELAB_DIR)/$$build; \
	  $(SYN) lint --top $(TOP) --rules chip --no-latches --portable --lists $(ELAB_DIR)/$$build/ \
	    -F rtl/build/$$build.f; \
	done

# ASAP7 LIBRARIES
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
LEF_DIR := $(PLATFORM_DIR)/lef

# Slow corner, regular threshold. The macros come last because the first
# library sets the time unit (picoseconds) and theirs is in nanoseconds.
SYNTH_CELL_LIBS := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACROS := fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_2048x39 fakeram7_256x32
SYNTH_LIBS := $(SYNTH_CELL_LIBS) $(SYNTH_MACROS:%=$(LIB_DIR)/%.lib)
SYNTH_LEFS := $(LEF_DIR)/asap7_tech_1x_201209.lef \
  $(LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYNTH_MACROS:%=$(LEF_DIR)/%.lef)

# The platform's own list of cells kept out of synthesis.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# SYNTHESIS
# Arrays in flops (tags, lock tables, FIFOs) may exceed the tool's default
# memory limit. Every array of the RAM table is far above this one, so one
# that misses its macro mapping still stops the run.
SYNTH_TOP ?= $(TOP)
SYNTH_BUILD ?= default
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_THREADS ?= $(shell nproc)
SYNTH_MEMORY_BITS := 65536

synth: syn-check
	@test -d "$(LIB_DIR)" || { echo "synth: ASAP7 platform not found in $(PLATFORM_DIR)" >&2; exit 1; }
	@test -f rtl/build/$(SYNTH_BUILD).f || { echo "synth: no build named $(SYNTH_BUILD)" >&2; exit 1; }
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_TOP), build $(SYNTH_BUILD), log in $(SYNTH_DIR)/synth.log"
	@SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_MEMORY_BITS=$(SYNTH_MEMORY_BITS) \
	  $(SYN) $(SYN_DIR)/synth.tcl $(SYNTH_TOP) rtl/build/$(SYNTH_BUILD).f syn/lam.sdc $(SYNTH_DIR) \
	  >$(SYNTH_DIR)/synth.log 2>&1; status=$$?; \
	  grep -E '^synth:|FLOW-04[0-4]' $(SYNTH_DIR)/synth.log; \
	  if [ $$status -ne 0 ]; then \
	    grep -q '^synth:' $(SYNTH_DIR)/synth.log || tail -n 5 $(SYNTH_DIR)/synth.log >&2; \
	    echo "synth: failed, see $(SYNTH_DIR)/synth.log" >&2; exit 1; \
	  fi
	@grep -q 'FLOW-040.* is met' $(SYNTH_DIR)/synth.log \
	  || { echo "synth: the clock is not met by the layout estimate" >&2; exit 1; }
