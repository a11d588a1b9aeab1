# LAYOUT TOOLS
PNR := laypnr
EQUIV := eqcheck
PNR_TOP := lam_slice
PNR_OPTIONS_FILE := rtl/cfg/lam_cfg_slice64.sv
PNR_OPTIONS := LAM_COMBINE LAM_HALF LAM_ECC LAM_CAS128 LAM_BI LAM_PAIR LAM_CACHE_LINES LAM_SFILT_SETS
PNR_SDC := syn/lam.sdc
PNR_CONFIG := syn/config.mk
PNR_CORES ?= 4
PNR_CLOCK_SKEW ?= 100
PNR_CLOCK_SPREAD := 150
PNR_EQUIV_WALL ?= 5400

PNR_DIR := $(BUILD_DIR)/pnr
PNR_ROOT = $(abspath $(PNR_DIR))
PNR_SYNTH_DIR = $(PNR_ROOT)/synth
PNR_FLOW_DIR = $(PNR_ROOT)/flow
PNR_EQUIV_DIR = $(PNR_ROOT)/equiv
PNR_RESULTS = $(PNR_FLOW_DIR)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_FLOW_DIR)/reports/asap7/$(PNR_TOP)/base
PNR_LOGS = $(PNR_FLOW_DIR)/logs/asap7/$(PNR_TOP)/base
PNR_NETLIST = $(PNR_SYNTH_DIR)/$(PNR_TOP).v

# The slice takes its options as parameters rather than from the options
# package, so each is handed over from the package here. Libraries, macro
# mapping and memory limit are those of make synth.
PNR_SOURCES = $(PNR_OPTIONS_FILE) -F rtl/lam_core.f
PNR_PARAMETERS = $(foreach option,$(PNR_OPTIONS),-G $(option)=lam_cfg_pkg::$(option))
PNR_DONT_USE = $(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)')
PNR_COMMA := ,
PNR_SPACE := $(subst ,, )
PNR_EQUIV_LIBS = $(subst $(PNR_SPACE),$(PNR_COMMA) ,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))

.PHONY: pnr pnr-check pnr-synth pnr-layout pnr-signoff pnr-equiv

pnr: pnr-check
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-synth pnr-layout; status=$$?; \
	echo "pnr: synthesis and layout took $$(( ($$(date +%s) - start) / 60 )) min" | tee $(PNR_DIR)/runtime.txt; \
	test $$status -eq 0
	@failed=""; \
	$(MAKE) --no-print-directory pnr-signoff || failed="$$failed sign-off"; \
	$(MAKE) --no-print-directory pnr-equiv || failed="$$failed equivalence"; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed" >&2; exit 1; fi; \
	echo "pnr: passed"

pnr-check: syn-check
	@command -v $(PNR) >/dev/null || { echo "pnr: layout tool $(PNR) not found" >&2; exit 1; }
	@command -v $(EQUIV) >/dev/null || { echo "pnr: equivalence checker $(EQUIV) not found" >&2; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: OpenROAD-flow-scripts not found in FLOW_HOME ($(FLOW_HOME))" >&2; exit 1; }
	@test -d "$(LIB_DIR)" || { echo "pnr: ASAP7 platform not found in $(PLATFORM_DIR)" >&2; exit 1; }

# SYNTHESIS
# The reference for the equivalence check is written from the same sources
# in the same step, so that both come from one state of the tree.
pnr-synth:
	@mkdir -p $(PNR_SYNTH_DIR) $(PNR_EQUIV_DIR)/in
	@echo "pnr: synthesis of $(PNR_TOP), log in $(PNR_SYNTH_DIR)/synth.log"
	@$(SYN) --top $(PNR_TOP) $(PNR_PARAMETERS) -D LAM_ASAP7_MACROS \
	  $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --lef ,$(SYNTH_LEFS)) $(PNR_DONT_USE) \
	  --sdc $(PNR_SDC) --same-polarity --mem-max-bits $(SYNTH_MEMORY_BITS) --threads $(PNR_CORES) \
	  --stages $(PNR_EQUIV_DIR)/in/stages --stat $(PNR_SYNTH_DIR)/cells.txt \
	  -o $(PNR_NETLIST) $(PNR_SOURCES) >$(PNR_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 5 $(PNR_SYNTH_DIR)/synth.log >&2; echo "pnr: synthesis failed" >&2; exit 1; }
	@grep -E 'FLOW-04[0-6]' $(PNR_SYNTH_DIR)/synth.log || true
	@$(SYN) ref --top $(PNR_TOP) $(PNR_PARAMETERS) -D LAM_ASAP7_MACROS \
	  $(addprefix --lib ,$(SYNTH_LIBS)) --findings $(PNR_EQUIV_DIR)/in/reference.findings \
	  -o $(PNR_EQUIV_DIR)/in/reference.v $(PNR_SOURCES) >$(PNR_SYNTH_DIR)/reference.log 2>&1 \
	  || { tail -n 5 $(PNR_SYNTH_DIR)/reference.log >&2; echo "pnr: reference for the equivalence check failed" >&2; exit 1; }
	@grep -E '^(x|z|undriven|full_case|parallel_case) ' $(PNR_EQUIV_DIR)/in/reference.findings \
	  | sed 's/^/pnr: reference leaves open: /' || true

# PLACE AND ROUTE
# The stock flow runs on the layout tool, and takes the netlist as it is.
# No flow variable of OpenROAD limits the skew of the tree, and with the
# tool's default of a tenth of the period the RAM macros came out some 300 ps
# ahead of the last registers. -max_skew holds the whole tree, macros
# included, to PNR_CLOCK_SKEW, which leaves room for what routing and repair
# add. It replaces the flow's CTS arguments, which the tool always applies.
pnr-layout:
	@mkdir -p $(PNR_FLOW_DIR)
	@echo "pnr: layout, logs in $(PNR_LOGS)"
	@cd $(PNR_FLOW_DIR) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) FLOW_HOME=$(FLOW_HOME) \
	  OPENROAD_EXE=$$(command -v $(PNR)) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	  NUM_CORES=$(PNR_CORES) CTS_ARGS='-max_skew $(PNR_CLOCK_SKEW)' finish >$(PNR_FLOW_DIR)/flow.log 2>&1 \
	  || { tail -n 20 $(PNR_FLOW_DIR)/flow.log >&2; echo "pnr: layout failed, see $(PNR_FLOW_DIR)/flow.log" >&2; exit 1; }

# SIGN-OFF
# Slacks at both corners, the clock arrival at macros and registers and the
# unrouted nets come from the report that the final step writes, the router's
# violations from its metrics. A figure that is missing fails the check, and so
# do macros and registers clocked more than PNR_CLOCK_SPREAD apart.
pnr-signoff:
	@report=$(PNR_REPORTS)/6_signoff.txt; metrics=$(PNR_LOGS)/5_2_route.json; \
	test -s $$report || { echo "pnr: no sign-off report $$report" >&2; exit 1; }; \
	test -s $$metrics || { echo "pnr: no router metrics $$metrics" >&2; exit 1; }; \
	cat $$report; \
	drc=$$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9]*\).*/\1/p' $$metrics); \
	echo "router violations $${drc:-missing}"; \
	awk -v drc="$$drc" -v spread=$(PNR_CLOCK_SPREAD) ' \
	  /^slack / { slacks++; if ($$5 < 0 || $$7 < 0) { print "pnr: negative " $$3 " slack at corner " $$2 > "/dev/stderr"; bad = 1 } } \
	  /^unrouted_nets / { routed = 1; if ($$2 != 0) { print "pnr: " $$2 " unrouted nets" > "/dev/stderr"; bad = 1 } } \
	  /^clock_arrival / { \
	    if ($$7 != 0 || $$8 != "min") { print "pnr: " $$7 " of " $$5 " clock pins of kind " $$3 " without an arrival at corner " $$2 > "/dev/stderr"; bad = 1; next } \
	    arrivals++; \
	    if (!($$2 in first) || $$9 < first[$$2]) first[$$2] = $$9; \
	    if (!($$2 in last) || $$11 > last[$$2]) last[$$2] = $$11 } \
	  END { \
	    for (corner in first) { \
	      printf "clock arrival at corner %s from %.1f to %.1f ps, %.1f ps apart\n", corner, first[corner], last[corner], last[corner] - first[corner]; \
	      if (last[corner] - first[corner] > spread) { print "pnr: clock arrival at macros and registers more than " spread " ps apart at corner " corner > "/dev/stderr"; bad = 1 } } \
	    if (slacks != 4 || arrivals != 4 || !routed) { print "pnr: the sign-off report is incomplete" > "/dev/stderr"; bad = 1 } \
	    if (drc == "") { print "pnr: no violation count in the router metrics" > "/dev/stderr"; bad = 1 } \
	    else if (drc != 0) { print "pnr: " drc " router violations" > "/dev/stderr"; bad = 1 } \
	    exit bad }' $$report

# EQUIVALENCE
# The checker refuses inputs in its working folder and paths through links,
# so it runs in the real folder with its inputs one folder below. The routed
# netlist has no filler or tap cells. Every x of the reference must be matched
# whatever value it takes (golden_x: free), so the RTL may leave no value open.
pnr-equiv:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "pnr: no routed netlist" >&2; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(PNR_EQUIV_DIR)/in/routed.v
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/reference.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP)'"; \
	  echo "verilog_design2_top: '$(PNR_TOP)'"; \
	  echo "liberty_files: [$(PNR_EQUIV_LIBS)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(PNR_EQUIV_WALL)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: equiv.log"; \
	} >$(PNR_EQUIV_DIR)/job.yaml
	@echo "pnr: equivalence of the routed netlist, output in $(PNR_EQUIV_DIR)/run.txt"
	@cd $$(realpath $(PNR_EQUIV_DIR)) && $(EQUIV) --config job.yaml >run.txt 2>&1; status=$$?; \
	tail -n 3 run.txt; \
	if [ $$status -ne 0 ]; then echo "pnr: the routed netlist is not proved equal to the RTL (exit $$status)" >&2; exit 1; fi
