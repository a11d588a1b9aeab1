BUILD_DIR ?= /tmp/lam_model
RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
TIMEOUT ?= 300

MODELS := lam_message lam_pipeline lam_bi lam_bi-2x2 lam_pair lam_pair-3 lam_pair-4
MESSAGE_VARIANTS := 1 2 3 4 5 6 7 8 9 10 11
PIPELINE_VARIANTS := 1 2 3 4 5
BI_VARIANTS := 1 2 3 4 5 6
VARIANTS := $(MESSAGE_VARIANTS:%=lam_message-v%) $(PIPELINE_VARIANTS:%=lam_pipeline-v%) \
            $(BI_VARIANTS:%=lam_bi-v%)

# Expected counterexample of each variant
expect.lam_message-v1 := deadlock
expect.lam_message-v2 := FLUSH completed before
expect.lam_message-v3 := FLUSH completed before
expect.lam_message-v4 := deadlock
expect.lam_message-v5 := value differs
expect.lam_message-v6 := poisoned line returned as good data
expect.lam_message-v7 := W beat taken from another slot
expect.lam_message-v8 := deadlock
expect.lam_message-v9 := found no write slot
expect.lam_message-v10 := poisoned line returned as good data
expect.lam_message-v11 := poisoned line returned as good data
expect.lam_pipeline-v1 := writeback data differs
expect.lam_pipeline-v2 := result that is not ready
expect.lam_pipeline-v3 := deadlock
expect.lam_pipeline-v4 := deadlock
expect.lam_pipeline-v5 := at most one owner
# A search on two threads may stop at either of two counterexamples of variant 4.
expect.lam_bi-v1 := holds at most one line
expect.lam_bi-v2 := deadlock
expect.lam_bi-v3 := keep a response while the line changes
expect.lam_bi-v4 := while the line changes\|listed as a holder
expect.lam_bi-v5 := listed as a holder
expect.lam_bi-v6 := listed as a holder

# The pipeline model has a clock rule that is always enabled, so a deadlock
# shows as a state that every clock edge leaves unchanged.
deadlock = $(if $(findstring pipeline,$1),stuttering,stuck)

.PHONY: all variants clean $(MODELS) $(VARIANTS)
.SECONDARY:

all: $(MODELS)

$(BUILD_DIR):
	mkdir -p $@

$(BUILD_DIR)/%.m: %.m | $(BUILD_DIR)
	cp $< $@

$(BUILD_DIR)/lam_message-v%.m: lam_message.m | $(BUILD_DIR)
	sed 's/^  VARIANT: 0;/  VARIANT: $*;/' $< > $@

$(BUILD_DIR)/lam_pipeline-v%.m: lam_pipeline.m | $(BUILD_DIR)
	sed 's/^  VARIANT: 0;/  VARIANT: $*;/' $< > $@

$(BUILD_DIR)/lam_bi-v%.m: lam_bi.m | $(BUILD_DIR)
	sed 's/^  VARIANT: 0;/  VARIANT: $*;/' $< > $@

# Second size of the back-invalidation model: two requests from each host
$(BUILD_DIR)/lam_bi-2x2.m: lam_bi.m | $(BUILD_DIR)
	sed -e 's/^  REQS: 3;/  REQS: 2;/' -e 's/^  REQS1: 1;/  REQS1: 2;/' $< > $@

# Larger sizes of the pair model, without injected errors or an extent update.
# The four-request run has only single ATOMICs and CAS pairs that match.
PAIR_QUIET := -e 's/^  ECCS: 1;/  ECCS: 0;/' -e 's/^  HALFERRS: 1;/  HALFERRS: 0;/' \
              -e 's/^  FILLERRS: 1;/  FILLERRS: 0;/' -e 's/^  UPDATES: 1;/  UPDATES: 0;/'

$(BUILD_DIR)/lam_pair-3.m: lam_pair.m | $(BUILD_DIR)
	sed $(PAIR_QUIET) -e 's/^  REQS: 1;/  REQS: 2;/' $< > $@

$(BUILD_DIR)/lam_pair-4.m: lam_pair.m | $(BUILD_DIR)
	sed $(PAIR_QUIET) -e 's/^  REQS: 1;/  REQS: 2;/' -e 's/^  REQS1: 1;/  REQS1: 2;/' \
	    -e 's/^  MIX: true;/  MIX: false;/' $< > $@

$(BUILD_DIR)/%.c: $(BUILD_DIR)/%.m
	$(RUMUR) --quiet --threads $(THREADS) --deadlock-detection $(call deadlock,$*) $< -o $@

$(BUILD_DIR)/%.bin: $(BUILD_DIR)/%.c
	$(CC) -O2 -mcx16 -o $@ $< -lpthread

$(MODELS): %: $(BUILD_DIR)/%.bin
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $(BUILD_DIR)/$*.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -h "states, .* rules fired" $(BUILD_DIR)/$*.log; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD_DIR)/$*.log \
	   || ! grep -q "rules fired" $(BUILD_DIR)/$*.log; then \
	  grep -h -A2 "error trace for" $(BUILD_DIR)/$*.log; \
	  echo "$*: FAILED (exit $$status, see $(BUILD_DIR)/$*.log)"; exit 1; \
	fi; \
	echo "$*: passed in $$((end - start)) s"

$(VARIANTS): %: $(BUILD_DIR)/%.bin
	@timeout $(TIMEOUT) $< > $(BUILD_DIR)/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 124 ] || ! grep -q "error(s) found" $(BUILD_DIR)/$*.log \
	   || ! grep -A2 "error trace for" $(BUILD_DIR)/$*.log | grep -q "$(expect.$*)"; then \
	  echo "$*: FAILED, expected a counterexample with '$(expect.$*)'"; exit 1; \
	fi; \
	echo "$*: counterexample found ($(expect.$*))"

variants: $(VARIANTS)

clean:
	rm -rf $(BUILD_DIR)
