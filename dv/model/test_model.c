#include <stdio.h>
#include <string.h>

#include "lam_model.h"

/* REQUEST AND RESPONSE PACKING */
enum { READ = 0, WRITE = 1, FETCH_ADD = 2, FETCH_FADD = 3, SWAP = 4, CAS = 7, ADD_P = 8,
       FADD_P = 11, FLUSH = 12, READ_S = 13, EVICT = 14 };
enum { S32 = 2, S64 = 3, U8 = 4, F16 = 8, BF16 = 9, F32 = 10, F64 = 11, B128 = 12 };
enum { OK = 0, DECODE_ERR = 1, ACCESS_ERR = 2, REQUEST_ERR = 3, MEM_ERR = 4 };

typedef struct {
  svBitVecVal bits[21];
} request_t;

typedef struct {
  svBitVecVal bits[17];
} response_t;

static int failures;
static int checks;

static void put_bits(svBitVecVal *vec, int lsb, int width, uint64_t value) {
  int i;
  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((value >> i) & 1)
      vec[bit >> 5] |= 1u << (bit & 31);
    else
      vec[bit >> 5] &= ~(1u << (bit & 31));
  }
}

static uint64_t get_bits(const svBitVecVal *vec, int lsb, int width) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (uint64_t)((vec[bit >> 5] >> (bit & 31)) & 1) << i;
  }
  return value;
}

static request_t request(int op, int etype, uint64_t addr, int tag) {
  request_t req;
  memset(&req, 0, sizeof(req));
  put_bits(req.bits, 641, 4, (uint64_t)op);
  put_bits(req.bits, 637, 4, (uint64_t)etype);
  put_bits(req.bits, 585, 52, addr);
  put_bits(req.bits, 577, 8, (uint64_t)tag);
  return req;
}

static void set_data(request_t *req, int offset, int size, uint64_t value) {
  put_bits(req->bits, 8 * offset, 8 * size, value);
}

static void set_mask(request_t *req, int offset, int size) {
  put_bits(req->bits, 512 + offset, size, ~0ull);
}

static void set_poison(request_t *req) { put_bits(req->bits, 576, 1, 1); }

static int rsp_status(const response_t *rsp) { return (int)get_bits(rsp->bits, 520, 3); }
static int rsp_poison(const response_t *rsp) { return (int)get_bits(rsp->bits, 519, 1); }
static int rsp_match(const response_t *rsp) { return (int)get_bits(rsp->bits, 518, 1); }
static int rsp_grant(const response_t *rsp) { return (int)get_bits(rsp->bits, 517, 1); }
static int rsp_flags(const response_t *rsp) { return (int)get_bits(rsp->bits, 512, 5); }
static int rsp_tag(const response_t *rsp) { return (int)get_bits(rsp->bits, 523, 8); }

static uint64_t rsp_data(const response_t *rsp, int offset, int size) {
  return get_bits(rsp->bits, 8 * offset, 8 * size);
}

static void expect(const char *what, uint64_t got, uint64_t expected) {
  checks++;
  if (got != expected) {
    failures++;
    printf("FAIL %s: got 0x%llx, expected 0x%llx\n", what, (unsigned long long)got,
           (unsigned long long)expected);
  }
}

static response_t op(int host, const request_t *req, int miss, int mem_err) {
  response_t rsp;
  lam_model_op(host, req->bits, miss, mem_err, 0, rsp.bits);
  return rsp;
}

static response_t op_granted(int host, const request_t *req, int miss, int mem_err) {
  response_t rsp;
  lam_model_op(host, req->bits, miss, mem_err, 1, rsp.bits);
  return rsp;
}

static int status(int host, const request_t *req, int miss) {
  response_t rsp = op(host, req, miss, 0);
  return rsp_status(&rsp);
}

static void line_vec(svBitVecVal *vec, uint64_t line) {
  vec[0] = (svBitVecVal)line;
  vec[1] = (svBitVecVal)(line >> 32);
}

static void memory_line(uint64_t line, int offset, int size, uint64_t value, int poison) {
  svBitVecVal address[2], data[16];
  memset(data, 0, sizeof(data));
  line_vec(address, line);
  put_bits(data, 8 * offset, 8 * size, value);
  lam_model_mem_write(address, data, poison);
}

static uint64_t memory_read(uint64_t line, int offset, int size, int *poison) {
  svBitVecVal address[2], data[16];
  line_vec(address, line);
  lam_model_mem_read(address, data, poison);
  return get_bits(data, 8 * offset, 8 * size);
}

static void setup(int combine, int cas128) {
  lam_model_reset(combine, 1, 1, cas128);
  lam_model_set_extent(0, 0x0F, 1);
  lam_model_set_extent(1, 0xFF, 0);
}

/* TESTS */
static void test_errors(void) {
  request_t req;
  response_t rsp;

  setup(1, 1);
  req = request(FETCH_ADD, F32, 1ull << 41, 7);
  expect("decode before request", status(0, &req, 0), DECODE_ERR);
  rsp = op(0, &req, 0, 0);
  expect("error tag", rsp_tag(&rsp), 7);
  req = request(FETCH_ADD, F32, 0x40, 1);
  expect("illegal type", status(7, &req, 0), REQUEST_ERR);
  req = request(FETCH_ADD, S64, 0x44, 1);
  expect("misaligned", status(0, &req, 0), REQUEST_ERR);
  req = request(ADD_P, S32, 0x40, 1);
  set_mask(&req, 0, 2);
  expect("partly masked", status(0, &req, 0), REQUEST_ERR);
  req = request(FETCH_ADD, S64, 0x40, 1);
  set_poison(&req);
  expect("poisoned atomic", status(0, &req, 0), REQUEST_ERR);
  req = request(READ, 0, 0x40, 1);
  expect("host not in mask", status(4, &req, 0), ACCESS_ERR);
  req = request(FETCH_ADD, S64, (1ull << 28) | 0x40, 1);
  expect("atomics disabled", status(4, &req, 0), ACCESS_ERR);
  req = request(WRITE, 0, (1ull << 28) | 0x40, 1);
  expect("write with atomics disabled", status(4, &req, 1), OK);
  req = request(ADD_P, U8, 0x40, 1);
  expect("empty mask", status(0, &req, 1), OK);
  lam_model_reset(1, 1, 1, 0);
  lam_model_set_extent(0, 0xFF, 1);
  req = request(CAS, B128, 0x40, 1);
  expect("CAS.B128 without the option", status(0, &req, 0), REQUEST_ERR);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);
}

static void test_fetching(void) {
  request_t req;
  response_t rsp;

  setup(1, 1);
  memory_line(1, 8, 8, ~0ull, 0);
  req = request(FETCH_ADD, S64, 0x48, 3);
  set_data(&req, 8, 8, 2);
  rsp = op(0, &req, 1, 0);
  expect("fetch_add old", rsp_data(&rsp, 8, 8), ~0ull);
  expect("fetch_add other bytes", rsp_data(&rsp, 0, 8), 0);
  rsp = op(0, &req, 0, 0);
  expect("fetch_add wraps", rsp_data(&rsp, 8, 8), 1);

  req = request(CAS, S64, 0x48, 4);
  set_data(&req, 8, 8, 3);
  set_data(&req, 40, 8, 0x1234);
  rsp = op(0, &req, 0, 0);
  expect("cas match", rsp_match(&rsp), 1);
  rsp = op(0, &req, 0, 0);
  expect("cas no match", rsp_match(&rsp), 0);
  expect("cas old", rsp_data(&rsp, 8, 8), 0x1234);

  req = request(CAS, B128, 0x40, 5);
  set_data(&req, 0, 8, 0);
  set_data(&req, 8, 8, 0x1234);
  set_data(&req, 32, 8, 0xAA);
  set_data(&req, 40, 8, 0xBB);
  rsp = op(0, &req, 0, 0);
  expect("cas128 match", rsp_match(&rsp), 1);
  req = request(READ, 0, 0x40, 6);
  rsp = op(0, &req, 0, 0);
  expect("cas128 low", rsp_data(&rsp, 0, 8), 0xAA);
  expect("cas128 high", rsp_data(&rsp, 8, 8), 0xBB);

  req = request(FETCH_FADD, F32, 0x50, 7);
  set_data(&req, 16, 4, 0x7F800001);
  rsp = op(0, &req, 0, 0);
  expect("fetch_fadd sNaN flags", rsp_flags(&rsp), 0x10);
  req = request(SWAP, F32, 0x50, 8);
  set_data(&req, 16, 4, 0x7F800001);
  rsp = op(0, &req, 0, 0);
  expect("swap returns canonical NaN", rsp_data(&rsp, 16, 4), 0x7FC00000);
  expect("swap raises nothing", rsp_flags(&rsp), 0);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);
}

/* Floats in elements 0-7, integers in 8-15: only touched elements are folded. */
static void test_touched_fold(void) {
  svBitVecVal address[2];
  request_t req;
  response_t rsp;
  int i;

  setup(1, 1);
  memory_line(2, 32, 8, 0x7F800001FFFFFFFFull, 0);
  req = request(FADD_P, F32, 0x80, 1);
  set_mask(&req, 0, 32);
  for (i = 0; i < 8; i++) set_data(&req, 4 * i, 4, 0x3F800000);
  rsp = op(1, &req, 1, 0);
  expect("posted status", rsp_status(&rsp), OK);
  line_vec(address, 2);
  expect("fold flags", (uint64_t)lam_model_fold(address), 0);
  req = request(READ, 0, 0x80, 2);
  rsp = op(1, &req, 0, 0);
  expect("touched element", rsp_data(&rsp, 0, 4), 0x3F800000);
  expect("untouched -1", rsp_data(&rsp, 32, 4), 0xFFFFFFFF);
  expect("untouched sNaN", rsp_data(&rsp, 36, 4), 0x7F800001);
  expect("no flags", rsp_flags(&rsp), 0);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);
}

/* 1 + 3 x 2^-25 rounds up once when combined, and never when rounded at each add. */
static void test_combine(int combine) {
  svBitVecVal address[2];
  request_t req;
  response_t rsp;
  int i;

  setup(combine, 1);
  memory_line(3, 0, 4, 0x3F800000, 0);
  req = request(FADD_P, F32, 0xC0, 1);
  set_mask(&req, 0, 4);
  set_data(&req, 0, 4, 0x33000000);
  for (i = 0; i < 3; i++) op(2, &req, i == 0, 0);
  line_vec(address, 3);
  if (combine) expect("fold flags", (uint64_t)lam_model_fold(address), 0x01);
  req = request(READ, 0, 0xC0, 2);
  rsp = op(2, &req, 0, 0);
  expect(combine ? "combined sum" : "sum rounded per add", rsp_data(&rsp, 0, 4),
         combine ? 0x3F800001 : 0x3F800000);
  expect("sticky nx", rsp_flags(&rsp), 0x01);
  rsp = op(2, &req, 0, 0);
  expect("sticky cleared", rsp_flags(&rsp), 0);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);
}

static void test_missing_fold(void) {
  request_t req;

  setup(1, 1);
  req = request(FADD_P, BF16, 0x100, 1);
  set_mask(&req, 0, 2);
  set_data(&req, 0, 2, 0x3F80);
  op(0, &req, 1, 0);
  req = request(READ, 0, 0x100, 2);
  op(0, &req, 0, 0);
  expect("read of an unfolded line reported", (uint64_t)lam_model_error_count(), 1);
}

static void test_poison(void) {
  svBitVecVal address[2];
  request_t req;
  response_t rsp;
  int poison;

  setup(1, 1);

  /* partial WRITE miss keeps memory poison, full one clears it */
  memory_line(5, 0, 8, 0, 1);
  req = request(WRITE, 0, 0x140, 1);
  set_mask(&req, 0, 8);
  set_data(&req, 0, 8, 0x55);
  rsp = op(0, &req, 1, 0);
  memory_read(5, 0, 8, &poison);
  expect("partial write keeps poison", (uint64_t)poison, 1);
  req = request(READ, 0, 0x140, 2);
  rsp = op(0, &req, 1, 0);
  expect("read of poisoned line", rsp_poison(&rsp), 1);
  expect("read status", rsp_status(&rsp), OK);
  req = request(WRITE, 0, 0x140, 3);
  set_mask(&req, 0, 64);
  rsp = op(0, &req, 1, 0);
  memory_read(5, 0, 8, &poison);
  expect("full write clears poison", (uint64_t)poison, 0);

  /* READ miss with an error, poison rewrite, then a waiter */
  req = request(READ, 0, 0x180, 4);
  rsp = op(0, &req, 1, 1);
  expect("read miss error status", rsp_status(&rsp), MEM_ERR);
  expect("read miss error poison", rsp_poison(&rsp), 1);
  line_vec(address, 6);
  lam_model_poison_wb(address);
  rsp = op(1, &req, 1, 0);
  expect("waiter status", rsp_status(&rsp), OK);
  expect("waiter poison", rsp_poison(&rsp), 1);

  /* fill error: no update, later ops see poison, eviction writes it */
  req = request(FETCH_ADD, S64, 0x1C0, 5);
  set_data(&req, 0, 8, 1);
  rsp = op(0, &req, 1, 1);
  expect("fill error status", rsp_status(&rsp), MEM_ERR);
  rsp = op(1, &req, 0, 0);
  expect("waiter on poisoned line", rsp_status(&rsp) | rsp_poison(&rsp) << 4, 0x10);
  line_vec(address, 7);
  lam_model_writeback(address, 0);
  memory_read(7, 0, 8, &poison);
  expect("evicted poison", (uint64_t)poison, 1);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);

  /* a modified line refilled without its writeback */
  req = request(FETCH_ADD, S64, 0x200, 6);
  set_data(&req, 0, 8, 1);
  op(0, &req, 1, 0);
  op(0, &req, 1, 0);
  expect("lost writeback reported", (uint64_t)lam_model_error_count(), 1);
}

static void test_flush(void) {
  svBitVecVal address[2];
  request_t req;
  response_t rsp;

  setup(1, 1);
  req = request(FADD_P, F64, 0x240, 1);
  set_mask(&req, 0, 8);
  set_data(&req, 0, 8, 0x7FF0000000000001ull);
  op(3, &req, 1, 0);
  line_vec(address, 9);
  expect("walk writeback flags", (uint64_t)lam_model_writeback(address, 1), 0x10);
  req = request(FLUSH, 0, 0x200, 2);
  set_data(&req, 0, 8, 0x100);
  expect("first half", (uint64_t)lam_model_flush(3, 0, req.bits, 0, 0, rsp.bits), 0);
  expect("second half", (uint64_t)lam_model_flush(3, 1, req.bits, 0, 0x10, rsp.bits), 1);
  expect("flush flags", rsp_flags(&rsp), 0x10);
  expect("flush status", rsp_status(&rsp), OK);
  expect("fflags untouched", (uint64_t)lam_model_fflags(1), 0);
}

/* Failed writebacks flag the hosts whose posted ops were in the line, and each flag bit is
   reported once by that host's next FLUSH. */
static int flush_status(int host, uint64_t addr) {
  request_t req = request(FLUSH, 0, addr, 9);
  response_t rsp;
  set_data(&req, 0, 8, 0x40);
  lam_model_flush(host, 0, req.bits, 0, 0, rsp.bits);
  lam_model_flush(host, 1, req.bits, 0, 0, rsp.bits);
  return rsp_status(&rsp);
}

static void test_failure_flag(void) {
  svBitVecVal address[2];
  request_t req;

  setup(1, 1);
  req = request(ADD_P, S32, 0x2C0, 1);
  set_mask(&req, 0, 4);
  op(3, &req, 1, 0);
  req = request(FETCH_ADD, S64, 0x2C8, 2);
  op(2, &req, 0, 0);
  line_vec(address, 11);
  lam_model_writeback(address, 0);
  expect("writeback takes the posted hosts", (uint64_t)lam_model_wb_hosts(address), 0x08);
  lam_model_flag_set(1, lam_model_wb_hosts(address));
  expect("flag set", (uint64_t)lam_model_flag(1), 0x08);
  expect("fetching op not counted", (uint64_t)flush_status(2, 0x2C0), OK);
  expect("decode error", (uint64_t)flush_status(3, 1ull << 45), DECODE_ERR);
  expect("kept by the decode error", (uint64_t)lam_model_flag(1), 0x08);
  expect("reported", (uint64_t)flush_status(3, 0x1000), MEM_ERR);
  expect("cleared", (uint64_t)lam_model_flag(1), 0);
  expect("reported once", (uint64_t)flush_status(3, 0x1000), OK);

  /* the refill starts an empty mask, and a poisoned line keeps its posting hosts */
  req = request(ADD_P, S32, 0x2C0, 3);
  set_mask(&req, 0, 4);
  op(1, &req, 1, 1);
  op(0, &req, 0, 0);
  lam_model_writeback(address, 0);
  expect("poisoned line", (uint64_t)lam_model_wb_hosts(address), 0x03);
  lam_model_poison_wb(address);
  expect("poison rewrite", (uint64_t)lam_model_wb_hosts(address), 0);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);
}

/* A FADD_P with no element selected still makes the line accumulate. */
static void test_empty_mask_fold(void) {
  svBitVecVal address[2];
  request_t req;
  response_t rsp;

  setup(1, 1);
  memory_line(10, 0, 4, 0x3F800000, 0);
  req = request(FADD_P, F32, 0x280, 1);
  op(0, &req, 1, 0);
  req = request(FETCH_ADD, S64, 0x288, 2);
  op(0, &req, 0, 0);
  expect("request after an empty FADD_P without a fold reported", (uint64_t)lam_model_error_count(), 1);

  setup(1, 1);
  memory_line(10, 0, 4, 0x3F800000, 0);
  req = request(FADD_P, F32, 0x280, 1);
  op(0, &req, 1, 0);
  line_vec(address, 10);
  expect("empty fold flags", (uint64_t)lam_model_fold(address), 0);
  req = request(READ, 0, 0x280, 2);
  rsp = op(0, &req, 0, 0);
  expect("empty fold keeps bits", rsp_data(&rsp, 0, 4), 0x3F800000);
  req = request(FADD_P, F16, 0x280, 3);
  op(0, &req, 0, 0);
  req = request(FADD_P, F16, 0x280, 4);
  op(0, &req, 0, 0);
  expect("same format continues", (uint64_t)lam_model_error_count(), 0);
  req = request(FADD_P, BF16, 0x280, 5);
  op(0, &req, 0, 0);
  expect("other widened format without a fold reported", (uint64_t)lam_model_error_count(), 1);

  setup(0, 1);
  req = request(FADD_P, F32, 0x280, 1);
  op(0, &req, 1, 0);
  req = request(READ, 0, 0x280, 2);
  op(0, &req, 0, 0);
  expect("no accumulation without the option", (uint64_t)lam_model_error_count(), 0);
}

static void record(int host, uint64_t line, int op, int status, int grant) {
  svBitVecVal address[2];
  line_vec(address, line);
  lam_model_record(host, address, op, status, grant);
}

/* READ_S returns the line like READ and EVICT changes nothing. */
static void test_read_s(void) {
  request_t req;
  response_t rsp;
  int poison;

  setup(1, 1);
  lam_model_set_bi(1);
  memory_line(12, 0, 8, 0x1122334455667788ull, 0);
  req = request(READ_S, 0, 0x300, 1);
  rsp = op_granted(3, &req, 1, 0);
  expect("read_s miss data", rsp_data(&rsp, 0, 8), 0x1122334455667788ull);
  expect("read_s miss status", rsp_status(&rsp), OK);
  expect("read_s grant", rsp_grant(&rsp), 1);

  req = request(FADD_P, F64, 0x300, 2);
  set_mask(&req, 8, 8);
  set_data(&req, 8, 8, 0x7FF0000000000001ull);
  op(0, &req, 1, 0);
  req = request(READ_S, 0, 0x300, 3);
  set_poison(&req);
  rsp = op(2, &req, 0, 0);
  expect("read_s ignores the request poison", rsp_status(&rsp), OK);
  expect("read_s hit sees the change", rsp_data(&rsp, 8, 8), 0x7FF8000000000000ull);
  expect("read_s returns the sticky flags", rsp_flags(&rsp), 0x10);
  expect("read_s refused", rsp_grant(&rsp), 0);
  req = request(READ, 0, 0x300, 4);
  rsp = op(2, &req, 0, 0);
  expect("sticky flags cleared by read_s", rsp_flags(&rsp), 0);

  req = request(FADD_P, F64, 0x300, 5);
  set_mask(&req, 8, 8);
  set_data(&req, 8, 8, 0x7FF0000000000001ull);
  op(0, &req, 0, 0);
  req = request(EVICT, 11, 0x308, 6);
  set_data(&req, 0, 8, 0xFFFF);
  set_poison(&req);
  rsp = op(3, &req, 0, 0);
  expect("evict status", rsp_status(&rsp), OK);
  expect("evict data", rsp_data(&rsp, 0, 8), 0);
  expect("evict flags", rsp_flags(&rsp), 0);
  expect("evict grant", rsp_grant(&rsp), 0);
  expect("evict leaves memory", memory_read(12, 0, 8, &poison), 0x1122334455667788ull);
  req = request(READ, 0, 0x300, 7);
  rsp = op(1, &req, 0, 0);
  expect("evict leaves the line", rsp_data(&rsp, 8, 8), 0x7FF8000000000000ull);
  expect("evict leaves the sticky flags", rsp_flags(&rsp), 0x10);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);

  /* read error: the grant does not depend on the status or poison */
  req = request(READ_S, 0, 0x340, 8);
  rsp = op_granted(0, &req, 1, 1);
  expect("read_s miss error status", rsp_status(&rsp), MEM_ERR);
  expect("read_s miss error poison", rsp_poison(&rsp), 1);
  expect("read_s miss error granted", rsp_grant(&rsp), 1);

  /* marks */
  lam_model_mark(2);
  expect("marked", (uint64_t)lam_model_marked(), 0x04);
  req = request(READ_S, 0, 0x300, 9);
  rsp = op_granted(2, &req, 0, 0);
  expect("grant to a marked host reported", (uint64_t)lam_model_error_count(), 1);
  expect("marked host not granted", rsp_grant(&rsp), 0);
  lam_model_unmark(0x04);
  rsp = op_granted(2, &req, 0, 0);
  expect("grant after the mark is cleared", rsp_grant(&rsp), 1);

  /* grants that no record may carry */
  req = request(READ, 0, 0x300, 10);
  op_granted(0, &req, 0, 0);
  expect("grant on a READ reported", (uint64_t)lam_model_error_count(), 2);
  req = request(READ_S, 0, 0x300, 11);
  rsp = op_granted(4, &req, 0, 0);
  expect("read_s of a host not in the mask", rsp_status(&rsp), ACCESS_ERR);
  expect("grant with an intake error reported", (uint64_t)lam_model_error_count(), 3);
  expect("no grant in the response", rsp_grant(&rsp), 0);
}

/* Grants add holders, EVICTs and ended recall BIs remove one, and a change removes every one. */
static void test_holders(void) {
  svBitVecVal address[2];

  setup(1, 1);
  lam_model_set_bi(1);
  line_vec(address, 20);
  record(1, 20, READ_S, OK, 1);
  record(2, 20, READ_S, MEM_ERR, 1);
  record(3, 20, READ_S, OK, 0);
  record(4, 20, READ_S, ACCESS_ERR, 1);
  expect("granted hosts", (uint64_t)lam_model_holders(address), 0x06);
  record(2, 20, EVICT, OK, 0);
  expect("evict", (uint64_t)lam_model_holders(address), 0x02);
  record(1, 20, EVICT, REQUEST_ERR, 0);
  expect("evict with an intake error", (uint64_t)lam_model_holders(address), 0x02);
  record(5, 20, READ_S, OK, 1);
  lam_model_bi_end(1, address);
  expect("recall end", (uint64_t)lam_model_holders(address), 0x20);
  lam_model_mark(5);
  expect("a mark keeps the record", (uint64_t)lam_model_holders(address), 0x20);
  record(0, 20, FETCH_ADD, ACCESS_ERR, 0);
  record(0, 20, READ, OK, 0);
  expect("no change", (uint64_t)lam_model_holders(address), 0x20);
  record(0, 20, CAS, MEM_ERR, 0);
  expect("change", (uint64_t)lam_model_holders(address), 0);
  record(6, 20, READ_S, OK, 1);
  record(0, 20, ADD_P, OK, 0);
  expect("posted change", (uint64_t)lam_model_holders(address), 0);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);
}

static void test_read_s_errors(void) {
  request_t req;

  setup(1, 1);
  lam_model_set_bi(1);
  req = request(READ_S, 0, 1ull << 41, 1);
  expect("read_s decode", status(0, &req, 0), DECODE_ERR);
  req = request(EVICT, 0, 0x40, 1);
  expect("evict host not in mask", status(4, &req, 0), ACCESS_ERR);
  req = request(READ_S, 0, (1ull << 28) | 0x40, 1);
  expect("read_s with atomics disabled", status(4, &req, 0), OK);
  req = request(EVICT, 0, (1ull << 28) | 0x40, 1);
  expect("evict with atomics disabled", status(4, &req, 0), OK);
  req = request(EVICT, 7, 0x48, 1);
  expect("evict ignores type and offset", status(0, &req, 0), OK);
  req = request(15, 0, 0x40, 1);
  expect("opcode 15", status(0, &req, 0), REQUEST_ERR);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);

  setup(1, 1);
  req = request(READ_S, 0, 0x40, 1);
  expect("read_s without the option", status(0, &req, 0), REQUEST_ERR);
  req = request(EVICT, 0, 0x40, 1);
  expect("evict without the option", status(0, &req, 0), REQUEST_ERR);
  req = request(READ_S, 0, 1ull << 41, 1);
  expect("decode before request", status(0, &req, 0), DECODE_ERR);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);
}

/* Probes vote on the line as it is, and only the fill changes it. */
static void test_pairs(void) {
  request_t req;
  response_t rsp;
  svBitVecVal data[16];
  int poison;

  setup(1, 1);
  memory_line(2, 8, 8, 0x55, 0);
  memory_line(3, 0, 8, 0x66, 1);
  req = request(CAS, S64, 0x88, 1);
  set_data(&req, 8, 8, 0x55);
  set_data(&req, 40, 8, 0x99);
  expect("probe fill, compare holds", (uint64_t)lam_model_probe(0, req.bits, 1, 0), 0);
  set_data(&req, 8, 8, 0x56);
  expect("compare fails", (uint64_t)lam_model_probe(0, req.bits, 0, 0), 2);
  lam_model_pair_apply(0, req.bits, rsp.bits);
  expect("memory unchanged before a writeback", memory_read(2, 8, 8, &poison), 0x55);
  expect("applied CAS match", rsp_match(&rsp), 1);
  expect("applied CAS old", rsp_data(&rsp, 8, 8), 0x55);
  expect("element after CAS", (uint64_t)lam_model_element(req.bits, data), 0);
  expect("element value", get_bits(data, 64, 64), 0x99);
  expect("element alone", get_bits(data, 0, 64), 0);

  req = request(FETCH_ADD, S64, 0xC0, 2);
  expect("poisoned line", (uint64_t)lam_model_probe(0, req.bits, 1, 0), 0x11);
  req = request(WRITE, 0, 0xC0, 3);
  expect("write on a poisoned line", (uint64_t)lam_model_probe(0, req.bits, 0, 0), 0x10);
  req = request(WRITE, 0, 0x100, 4);
  expect("write fill error", (uint64_t)lam_model_probe(0, req.bits, 1, 1), 0x13);
  expect("model errors", (uint64_t)lam_model_error_count(), 0);
}

int main(void) {
  test_errors();
  test_fetching();
  test_touched_fold();
  test_combine(1);
  test_combine(0);
  test_missing_fold();
  test_poison();
  test_flush();
  test_failure_flag();
  test_empty_mask_fold();
  test_read_s();
  test_holders();
  test_read_s_errors();
  test_pairs();
  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
