CC ?= cc
CFLAGS ?= -O2 -std=c99 -Wall -Wextra
BUILD_DIR ?= ../../build/dv/model
CASES := ../tests/cases/fp_add.txt ../tests/cases/fp_cvt.txt ../tests/cases/fp_minmax.txt
SOURCES := lam_model.c lam_model.h

.PHONY: check cases

check: $(BUILD_DIR)/test_fp $(BUILD_DIR)/test_model
	$(BUILD_DIR)/test_fp $(CASES)
	$(BUILD_DIR)/test_model

$(BUILD_DIR)/test_fp: test_fp.c $(SOURCES) | $(BUILD_DIR)
	$(CC) $(CFLAGS) -DLAM_MODEL_STANDALONE -o $@ test_fp.c lam_model.c

$(BUILD_DIR)/test_model: test_model.c $(SOURCES) | $(BUILD_DIR)
	$(CC) $(CFLAGS) -DLAM_MODEL_STANDALONE -o $@ test_model.c lam_model.c

$(BUILD_DIR):
	mkdir -p $@

# Regenerates the committed tables, with the packages of dv/requirements.txt installed.
cases:
	python3 gen_fp_cases.py
