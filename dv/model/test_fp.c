#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lam_model.h"

#define MAX_REPORTS 20

typedef struct {
  const char *name;
  int kind; /* 0 add, 1 convert, 2 min, 3 max */
  int fmt;
  int to;
  int cases;
  int failures;
} fp_op_t;

static fp_op_t ops[] = {
    {"add_f16", 0, LAM_FMT_F16, 0, 0, 0},
    {"add_bf16", 0, LAM_FMT_BF16, 0, 0, 0},
    {"add_f32", 0, LAM_FMT_F32, 0, 0, 0},
    {"add_f64", 0, LAM_FMT_F64, 0, 0, 0},
    {"cvt_f16_f32", 1, LAM_FMT_F16, LAM_FMT_F32, 0, 0},
    {"cvt_bf16_f32", 1, LAM_FMT_BF16, LAM_FMT_F32, 0, 0},
    {"cvt_f32_f64", 1, LAM_FMT_F32, LAM_FMT_F64, 0, 0},
    {"cvt_f64_f32", 1, LAM_FMT_F64, LAM_FMT_F32, 0, 0},
    {"cvt_f32_f16", 1, LAM_FMT_F32, LAM_FMT_F16, 0, 0},
    {"cvt_f32_bf16", 1, LAM_FMT_F32, LAM_FMT_BF16, 0, 0},
    {"min_f32", 2, LAM_FMT_F32, 0, 0, 0},
    {"max_f32", 3, LAM_FMT_F32, 0, 0, 0},
    {"min_f64", 2, LAM_FMT_F64, 0, 0, 0},
    {"max_f64", 3, LAM_FMT_F64, 0, 0, 0},
};

#define NUM_OPS (sizeof(ops) / sizeof(ops[0]))

static fp_op_t *find_op(const char *name) {
  size_t i;
  for (i = 0; i < NUM_OPS; i++)
    if (!strcmp(ops[i].name, name)) return &ops[i];
  return NULL;
}

static uint64_t compute(const fp_op_t *op, uint64_t a, uint64_t b, unsigned *flags) {
  switch (op->kind) {
    case 0:
      return lam_fp_add(op->fmt, a, b, flags);
    case 1:
      return lam_fp_convert(op->fmt, op->to, a, flags);
    default:
      return lam_fp_minmax(op->fmt, a, b, op->kind == 3, flags);
  }
}

static int run_file(const char *path, int *reports) {
  FILE *file = fopen(path, "r");
  char text[256];
  int line_number = 0;
  int errors = 0;

  if (!file) {
    fprintf(stderr, "test_fp: cannot open %s\n", path);
    return 1;
  }
  while (fgets(text, sizeof(text), file)) {
    char name[32];
    uint64_t a, b, expected, result;
    unsigned expected_flags, flags = 0;
    fp_op_t *op;

    line_number++;
    if (text[0] == '#' || text[0] == '\n') continue;
    if (sscanf(text, "%31s %" SCNx64 " %" SCNx64 " %" SCNx64 " %x", name, &a, &b, &expected,
               &expected_flags) != 5 ||
        !(op = find_op(name))) {
      fprintf(stderr, "test_fp: %s:%d: cannot parse: %s", path, line_number, text);
      errors++;
      continue;
    }

    result = compute(op, a, b, &flags);
    op->cases++;
    if (result != expected || flags != expected_flags) {
      op->failures++;
      if ((*reports)++ < MAX_REPORTS)
        printf("FAIL %s:%d %s %" PRIx64 " %" PRIx64 ": got %" PRIx64 " flags %02x, expected %" PRIx64
               " flags %02x\n",
               path, line_number, name, a, b, result, flags, expected, expected_flags);
    }
  }
  fclose(file);
  return errors;
}

int main(int argc, char **argv) {
  int errors = 0, reports = 0, cases = 0, failures = 0;
  size_t i;
  int arg;

  if (argc < 2) {
    fprintf(stderr, "usage: test_fp TABLE...\n");
    return 2;
  }
  for (arg = 1; arg < argc; arg++) errors += run_file(argv[arg], &reports);

  for (i = 0; i < NUM_OPS; i++) {
    printf("%-14s %6d cases %6d failed\n", ops[i].name, ops[i].cases, ops[i].failures);
    if (ops[i].cases == 0) {
      fprintf(stderr, "test_fp: no cases for %s\n", ops[i].name);
      errors++;
    }
    cases += ops[i].cases;
    failures += ops[i].failures;
  }
  printf("%d passed, %d failed\n", cases - failures, failures);
  return (failures || errors) ? 1 : 0;
}
