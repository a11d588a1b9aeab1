#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lam_model.h"

/* IEEE FORMATS */
typedef struct {
  int exp_bits;
  int frac_bits;
} fp_format_t;

static const fp_format_t fp_formats[4] = {
    {5, 10},  /* F16 */
    {8, 7},   /* BF16 */
    {8, 23},  /* F32 */
    {11, 52}, /* F64 */
};

enum { FP_ZERO, FP_FINITE, FP_INF, FP_QNAN, FP_SNAN };

typedef struct {
  int sign;
  int cls;
  int exp; /* value = sig * 2^exp */
  uint64_t sig;
} fp_value_t;

static int fp_bias(int fmt) { return (1 << (fp_formats[fmt].exp_bits - 1)) - 1; }

static uint64_t fp_exp_mask(int fmt) { return (1ull << fp_formats[fmt].exp_bits) - 1; }

static uint64_t fp_frac_mask(int fmt) { return (1ull << fp_formats[fmt].frac_bits) - 1; }

static uint64_t fp_sign_bit(int fmt) {
  return 1ull << (fp_formats[fmt].exp_bits + fp_formats[fmt].frac_bits);
}

static uint64_t fp_canonical_nan(int fmt) {
  int frac_bits = fp_formats[fmt].frac_bits;
  return (fp_exp_mask(fmt) << frac_bits) | (1ull << (frac_bits - 1));
}

static uint64_t fp_inf(int fmt, int sign) {
  return (sign ? fp_sign_bit(fmt) : 0) | (fp_exp_mask(fmt) << fp_formats[fmt].frac_bits);
}

static uint64_t fp_zero(int fmt, int sign) { return sign ? fp_sign_bit(fmt) : 0; }

static fp_value_t fp_unpack(int fmt, uint64_t bits) {
  int frac_bits = fp_formats[fmt].frac_bits;
  uint64_t biased = (bits >> frac_bits) & fp_exp_mask(fmt);
  uint64_t frac = bits & fp_frac_mask(fmt);
  fp_value_t value;

  value.sign = (bits & fp_sign_bit(fmt)) != 0;
  value.exp = 0;
  value.sig = 0;
  if (biased == fp_exp_mask(fmt)) {
    if (frac == 0)
      value.cls = FP_INF;
    else
      value.cls = ((frac >> (frac_bits - 1)) & 1) ? FP_QNAN : FP_SNAN;
  } else if (biased == 0) {
    value.cls = frac == 0 ? FP_ZERO : FP_FINITE;
    value.sig = frac;
    value.exp = 1 - fp_bias(fmt) - frac_bits;
  } else {
    value.cls = FP_FINITE;
    value.sig = frac | (1ull << frac_bits);
    value.exp = (int)biased - fp_bias(fmt) - frac_bits;
  }
  return value;
}

static int fp_is_nan(const fp_value_t *value) {
  return value->cls == FP_QNAN || value->cls == FP_SNAN;
}

static int leading_bit(uint64_t x) {
  int n = 63;
  while (!((x >> n) & 1)) n--;
  return n;
}

static uint64_t shift_right_jam(uint64_t x, int distance) {
  if (distance <= 0) return x;
  if (distance >= 64) return x != 0;
  return (x >> distance) | ((x & ((1ull << distance) - 1)) != 0);
}

/* Round sig (leading bit at 63) right by shift bits, ties to even. */
static uint64_t round_shift(uint64_t sig, int shift, int *inexact) {
  uint64_t kept, rest, half;

  if (shift >= 65) {
    *inexact = sig != 0;
    return 0;
  }
  if (shift == 64) {
    *inexact = sig != 0;
    return (sig >> 63) && (sig & ~(1ull << 63));
  }
  kept = sig >> shift;
  rest = sig & ((1ull << shift) - 1);
  half = 1ull << (shift - 1);
  *inexact = rest != 0;
  if (rest > half || (rest == half && (kept & 1))) kept++;
  return kept;
}

/* Pack sig * 2^exp into fmt with one rounding. A sticky bit may sit in bit 0 of sig as long as
   sig holds at least two bits more than the format's precision. */
static uint64_t fp_round_pack(int fmt, int sign, int exp, uint64_t sig, unsigned *flags) {
  int frac_bits = fp_formats[fmt].frac_bits;
  int precision = frac_bits + 1;
  int emin = 1 - fp_bias(fmt);
  int emax = fp_bias(fmt);
  int lead = leading_bit(sig);
  int e = exp + lead;
  int shift = 64 - precision;
  int tiny = 0;
  int inexact;
  uint64_t kept;
  uint64_t bits;

  sig <<= 63 - lead;

  /* tininess after rounding */
  if (e < emin) {
    int unused;
    uint64_t unbounded = round_shift(sig, shift, &unused);
    tiny = !(e == emin - 1 && unbounded == (1ull << precision));
    shift += emin - e;
  }

  kept = round_shift(sig, shift, &inexact);
  if (e >= emin) {
    if (kept == (1ull << precision)) {
      kept >>= 1;
      e++;
    }
    if (e > emax) {
      *flags |= LAM_FLAG_OF | LAM_FLAG_NX;
      return fp_inf(fmt, sign);
    }
    bits = ((uint64_t)(e + fp_bias(fmt)) << frac_bits) | (kept & fp_frac_mask(fmt));
  } else {
    /* a carry into bit frac_bits gives the smallest normal */
    bits = kept;
  }
  if (inexact) *flags |= LAM_FLAG_NX;
  if (inexact && tiny) *flags |= LAM_FLAG_UF;
  return bits | (sign ? fp_sign_bit(fmt) : 0);
}

uint64_t lam_fp_add(int fmt, uint64_t a, uint64_t b, unsigned *flags) {
  fp_value_t x = fp_unpack(fmt, a);
  fp_value_t y = fp_unpack(fmt, b);
  uint64_t sig_x, sig_y, sum;
  int sign;

  /* specials */
  if (fp_is_nan(&x) || fp_is_nan(&y)) {
    if (x.cls == FP_SNAN || y.cls == FP_SNAN) *flags |= LAM_FLAG_NV;
    return fp_canonical_nan(fmt);
  }
  if (x.cls == FP_INF && y.cls == FP_INF && x.sign != y.sign) {
    *flags |= LAM_FLAG_NV;
    return fp_canonical_nan(fmt);
  }
  if (x.cls == FP_INF) return fp_inf(fmt, x.sign);
  if (y.cls == FP_INF) return fp_inf(fmt, y.sign);
  if (x.cls == FP_ZERO && y.cls == FP_ZERO) return fp_zero(fmt, x.sign & y.sign);
  if (x.cls == FP_ZERO) return b & (2 * fp_sign_bit(fmt) - 1);
  if (y.cls == FP_ZERO) return a & (2 * fp_sign_bit(fmt) - 1);

  /* align to the larger exponent, eight guard bits */
  if (x.exp < y.exp) {
    fp_value_t swap = x;
    x = y;
    y = swap;
  }
  sig_x = x.sig << 8;
  sig_y = shift_right_jam(y.sig << 8, x.exp - y.exp);

  if (x.sign == y.sign) {
    sum = sig_x + sig_y;
    sign = x.sign;
  } else if (sig_x >= sig_y) {
    sum = sig_x - sig_y;
    sign = x.sign;
  } else {
    sum = sig_y - sig_x;
    sign = y.sign;
  }
  if (sum == 0) return fp_zero(fmt, 0);
  return fp_round_pack(fmt, sign, x.exp - 8, sum, flags);
}

uint64_t lam_fp_convert(int from, int to, uint64_t bits, unsigned *flags) {
  fp_value_t x = fp_unpack(from, bits);

  switch (x.cls) {
    case FP_SNAN:
      *flags |= LAM_FLAG_NV;
      return fp_canonical_nan(to);
    case FP_QNAN:
      return fp_canonical_nan(to);
    case FP_INF:
      return fp_inf(to, x.sign);
    case FP_ZERO:
      return fp_zero(to, x.sign);
    default:
      return fp_round_pack(to, x.sign, x.exp, x.sig, flags);
  }
}

static int64_t fp_order_key(int fmt, uint64_t bits) {
  uint64_t magnitude = bits & (fp_sign_bit(fmt) - 1);
  return (bits & fp_sign_bit(fmt)) ? -(int64_t)magnitude - 1 : (int64_t)magnitude;
}

uint64_t lam_fp_minmax(int fmt, uint64_t a, uint64_t b, int is_max, unsigned *flags) {
  fp_value_t x = fp_unpack(fmt, a);
  fp_value_t y = fp_unpack(fmt, b);
  int64_t key_a, key_b;

  if (fp_is_nan(&x) || fp_is_nan(&y)) {
    if (x.cls == FP_SNAN || y.cls == FP_SNAN) *flags |= LAM_FLAG_NV;
    return fp_canonical_nan(fmt);
  }
  key_a = fp_order_key(fmt, a);
  key_b = fp_order_key(fmt, b);
  if (is_max) return key_a >= key_b ? a : b;
  return key_a <= key_b ? a : b;
}

/* ENGINE CONSTANTS */
enum {
  OP_READ = 0,
  OP_WRITE = 1,
  OP_FETCH_ADD = 2,
  OP_FETCH_FADD = 3,
  OP_SWAP = 4,
  OP_FETCH_MIN = 5,
  OP_FETCH_MAX = 6,
  OP_CAS = 7,
  OP_ADD_P = 8,
  OP_MIN_P = 9,
  OP_MAX_P = 10,
  OP_FADD_P = 11,
  OP_FLUSH = 12,
  OP_READ_S = 13,
  OP_EVICT = 14
};

enum {
  ET_S8 = 0,
  ET_S16 = 1,
  ET_S32 = 2,
  ET_S64 = 3,
  ET_U8 = 4,
  ET_U16 = 5,
  ET_U32 = 6,
  ET_U64 = 7,
  ET_F16 = 8,
  ET_BF16 = 9,
  ET_F32 = 10,
  ET_F64 = 11,
  ET_B128 = 12
};

enum { ST_OK = 0, ST_DECODE_ERR = 1, ST_ACCESS_ERR = 2, ST_REQUEST_ERR = 3, ST_MEM_ERR = 4 };

enum { MEM_OKAY = 0, MEM_ERROR = 1, MEM_CONTAINED = 2 };

#define LINE_BYTES 64
#define LINE_ADDR_BITS 35
#define NUM_HOSTS 8
#define NUM_SLICES 2
#define NUM_EXTENTS 8192
#define EXTENT_LSB 28
#define POOL_ADDR_BITS 41
#define ACC_ELEMS 32

/* REQUEST AND RESPONSE BIT POSITIONS */
#define REQ_DATA_LSB 0
#define REQ_MASK_LSB 512
#define REQ_POISON_BIT 576
#define REQ_TAG_LSB 577
#define REQ_ADDR_LSB 585
#define REQ_ETYPE_LSB 637
#define REQ_OP_LSB 641
#define REQ_WORDS 21

#define RSP_DATA_LSB 0
#define RSP_FLAGS_LSB 512
#define RSP_GRANT_BIT 517
#define RSP_MATCH_BIT 518
#define RSP_POISON_BIT 519
#define RSP_STATUS_LSB 520
#define RSP_TAG_LSB 523
#define RSP_WORDS 17

/* BIT VECTORS */
static uint64_t vec_get(const svBitVecVal *vec, int lsb, int width) {
  uint64_t value = 0;
  int i;

  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (uint64_t)((vec[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

static void vec_set(svBitVecVal *vec, int lsb, int width, uint64_t value) {
  int i;

  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1)
      vec[bit >> 5] |= mask;
    else
      vec[bit >> 5] &= ~mask;
  }
}

static void vec_get_bytes(const svBitVecVal *vec, int lsb, uint8_t *bytes, int count) {
  int i;
  for (i = 0; i < count; i++) bytes[i] = (uint8_t)vec_get(vec, lsb + 8 * i, 8);
}

static void vec_set_bytes(svBitVecVal *vec, int lsb, const uint8_t *bytes, int count) {
  int i;
  for (i = 0; i < count; i++) vec_set(vec, lsb + 8 * i, 8, bytes[i]);
}

static uint64_t get_le(const uint8_t *bytes, int offset, int size) {
  uint64_t value = 0;
  int i;
  for (i = size - 1; i >= 0; i--) value = (value << 8) | bytes[offset + i];
  return value;
}

static void put_le(uint8_t *bytes, int offset, int size, uint64_t value) {
  int i;
  for (i = 0; i < size; i++) bytes[offset + i] = (uint8_t)(value >> (8 * i));
}

/* LINE MAPS */
typedef struct {
  uint8_t data[LINE_BYTES];
  int poison;
  int unknown; /* both attempts of a writeback failed */
} mem_line_t;

typedef struct {
  int valid; /* the model holds the line's value */
  int poison;
  unsigned sticky;
  int acc_etype; /* -1 for a plain line */
  uint32_t touched;
  uint64_t acc[ACC_ELEMS];
  uint8_t data[LINE_BYTES];
  unsigned hosts;    /* posted ops entered since the fill or the last writeback */
  unsigned wb_hosts; /* taken by the last writeback */
  unsigned holders;  /* recorded holders */
} cache_line_t;

typedef struct {
  uint64_t key;
  void *value;
} map_slot_t;

typedef struct {
  map_slot_t *slots;
  size_t capacity;
  size_t count;
} line_map_t;

#define MAP_USED (1ull << 63)

static void *map_find(const line_map_t *map, uint64_t key) {
  size_t i;

  if (!map->capacity) return NULL;
  i = (size_t)(key * 0x9E3779B97F4A7C15ull) & (map->capacity - 1);
  while (map->slots[i].key) {
    if (map->slots[i].key == (key | MAP_USED)) return map->slots[i].value;
    i = (i + 1) & (map->capacity - 1);
  }
  return NULL;
}

static void map_insert(line_map_t *map, uint64_t key, void *value);

static void map_grow(line_map_t *map) {
  line_map_t bigger;
  size_t i;

  bigger.capacity = map->capacity ? map->capacity * 2 : 1024;
  bigger.count = 0;
  bigger.slots = calloc(bigger.capacity, sizeof(map_slot_t));
  if (!bigger.slots) {
    fprintf(stderr, "lam_model: out of memory\n");
    exit(1);
  }
  for (i = 0; i < map->capacity; i++)
    if (map->slots[i].key) map_insert(&bigger, map->slots[i].key & ~MAP_USED, map->slots[i].value);
  free(map->slots);
  *map = bigger;
}

static void map_insert(line_map_t *map, uint64_t key, void *value) {
  size_t i;

  if (2 * (map->count + 1) > map->capacity) map_grow(map);
  i = (size_t)(key * 0x9E3779B97F4A7C15ull) & (map->capacity - 1);
  while (map->slots[i].key) i = (i + 1) & (map->capacity - 1);
  map->slots[i].key = key | MAP_USED;
  map->slots[i].value = value;
  map->count++;
}

static void map_clear(line_map_t *map) {
  size_t i;
  for (i = 0; i < map->capacity; i++) free(map->slots[i].value);
  free(map->slots);
  map->slots = NULL;
  map->capacity = 0;
  map->count = 0;
}

/* MODEL STATE */
static struct {
  int combine;
  int half;
  int ecc;
  int cas128;
  int bi;
  unsigned marked; /* hosts marked unresponsive */
  uint16_t extent[NUM_EXTENTS];
  line_map_t memory;
  line_map_t lines;
  unsigned fflags[NUM_SLICES];
  int contained[NUM_SLICES];
  unsigned failed[NUM_SLICES]; /* per-host failure flag */
  int flush_halves[NUM_HOSTS];
  int flush_status[NUM_HOSTS];
  unsigned flush_rsp_flags[NUM_HOSTS];
  int errors;
} model;

static void model_error(const char *what, uint64_t line) {
  model.errors++;
  fprintf(stderr, "lam_model: error: %s (line 0x%09llx)\n", what, (unsigned long long)line);
}

static mem_line_t *mem_line(uint64_t line) {
  mem_line_t *entry = map_find(&model.memory, line);

  if (!entry) {
    entry = calloc(1, sizeof(*entry));
    map_insert(&model.memory, line, entry);
  }
  return entry;
}

static cache_line_t *cache_line(uint64_t line) {
  cache_line_t *entry = map_find(&model.lines, line);

  if (!entry) {
    entry = calloc(1, sizeof(*entry));
    entry->acc_etype = -1;
    map_insert(&model.lines, line, entry);
  }
  return entry;
}

static uint64_t line_arg(const svBitVecVal *line) { return vec_get(line, 0, LINE_ADDR_BITS); }

/* ELEMENT FORMATS */
static int etype_bytes(int etype) {
  switch (etype) {
    case ET_S8:
    case ET_U8:
      return 1;
    case ET_S16:
    case ET_U16:
    case ET_F16:
    case ET_BF16:
      return 2;
    case ET_S32:
    case ET_U32:
    case ET_F32:
      return 4;
    case ET_B128:
      return 16;
    default:
      return 8;
  }
}

static int etype_fmt(int etype) {
  switch (etype) {
    case ET_F16:
      return LAM_FMT_F16;
    case ET_BF16:
      return LAM_FMT_BF16;
    case ET_F32:
      return LAM_FMT_F32;
    default:
      return LAM_FMT_F64;
  }
}

static int acc_fmt(int etype) { return etype == ET_F32 ? LAM_FMT_F64 : LAM_FMT_F32; }

static int etype_signed(int etype) { return etype <= ET_S64; }

static int is_fetching(int op) { return op >= OP_FETCH_ADD && op <= OP_CAS; }

static int is_posted(int op) { return op >= OP_ADD_P && op <= OP_FADD_P; }

static int legal(int op, int etype) {
  switch (op) {
    case OP_READ:
    case OP_WRITE:
      return 1;
    case OP_READ_S:
    case OP_EVICT:
      return model.bi;
    case OP_FETCH_ADD:
      return etype == ET_S32 || etype == ET_U32 || etype == ET_S64 || etype == ET_U64;
    case OP_FETCH_FADD:
      return etype == ET_F32 || etype == ET_F64;
    case OP_SWAP:
    case OP_FETCH_MIN:
    case OP_FETCH_MAX:
      return etype == ET_S32 || etype == ET_U32 || etype == ET_F32 || etype == ET_S64 ||
             etype == ET_U64 || etype == ET_F64;
    case OP_CAS:
      return etype == ET_S32 || etype == ET_U32 || etype == ET_F32 || etype == ET_S64 ||
             etype == ET_U64 || etype == ET_F64 || (etype == ET_B128 && model.cas128);
    case OP_ADD_P:
    case OP_MIN_P:
    case OP_MAX_P:
      return etype <= ET_U64;
    case OP_FADD_P:
      return etype == ET_F32 || etype == ET_F64 ||
             ((etype == ET_BF16 || etype == ET_F16) && model.half);
    default:
      return 0;
  }
}

/* FOLD */
static unsigned fold_line(cache_line_t *entry) {
  unsigned flags = 0;
  int size, count, i;

  if (entry->acc_etype < 0) return 0;
  size = etype_bytes(entry->acc_etype);
  count = LINE_BYTES / size;
  for (i = 0; i < count; i++)
    if ((entry->touched >> i) & 1)
      put_le(entry->data, i * size, size,
             lam_fp_convert(acc_fmt(entry->acc_etype), etype_fmt(entry->acc_etype), entry->acc[i],
                            &flags));
  entry->acc_etype = -1;
  entry->touched = 0;
  entry->sticky |= flags;
  return flags;
}

/* Memory value of a line as a cached copy. A copy that still differs from memory was never
   written back. A contained slice reads everything as poisoned, so a lost copy cannot be seen
   there and is not reported. */
static cache_line_t *refill(uint64_t line, int mem_err) {
  cache_line_t *entry = cache_line(line);
  mem_line_t *memory = mem_line(line);

  if (mem_err == MEM_CONTAINED) model.contained[line & 1] = 1;
  if (entry->valid && !model.contained[line & 1]) {
    int lost = entry->sticky != 0 || (entry->acc_etype >= 0 && entry->touched != 0) ||
               entry->poison != memory->poison ||
               (!entry->poison && memcmp(entry->data, memory->data, LINE_BYTES) != 0);
    if (lost && !memory->unknown) model_error("line read from memory without its writeback", line);
  }
  memcpy(entry->data, memory->data, LINE_BYTES);
  entry->valid = 1;
  entry->poison = memory->poison || memory->unknown || mem_err != MEM_OKAY;
  entry->sticky = 0;
  entry->acc_etype = -1;
  entry->touched = 0;
  entry->hosts = 0;
  return entry;
}

static cache_line_t *current(uint64_t line) {
  cache_line_t *entry = cache_line(line);

  if (!entry->valid) {
    mem_line_t *memory = mem_line(line);
    memcpy(entry->data, memory->data, LINE_BYTES);
    entry->valid = 1;
    entry->poison = memory->poison || memory->unknown;
    entry->sticky = 0;
    entry->acc_etype = -1;
    entry->touched = 0;
    entry->hosts = 0;
  }
  return entry;
}

/* REQUEST CHECKS */
typedef struct {
  int op;
  int etype;
  uint64_t addr;
  int tag;
  int poison;
  uint8_t mask[LINE_BYTES];
  uint8_t data[LINE_BYTES];
} request_t;

static request_t unpack_request(const svBitVecVal *req) {
  request_t request;
  uint8_t mask_bytes[8];
  int i;

  request.op = (int)vec_get(req, REQ_OP_LSB, 4);
  request.etype = (int)vec_get(req, REQ_ETYPE_LSB, 4);
  request.addr = vec_get(req, REQ_ADDR_LSB, 52);
  request.tag = (int)vec_get(req, REQ_TAG_LSB, 8);
  request.poison = (int)vec_get(req, REQ_POISON_BIT, 1);
  vec_get_bytes(req, REQ_DATA_LSB, request.data, LINE_BYTES);
  vec_get_bytes(req, REQ_MASK_LSB, mask_bytes, 8);
  for (i = 0; i < LINE_BYTES; i++) request.mask[i] = (mask_bytes[i >> 3] >> (i & 7)) & 1;
  return request;
}

static int element_masked(const request_t *request, int offset, int size) {
  int set = 0, i;
  for (i = 0; i < size; i++) set += request->mask[offset + i];
  return set == size ? 1 : set == 0 ? 0 : -1;
}

static int check_request(int host, const request_t *request) {
  int extent_word;
  int i;

  if (request->addr >> POOL_ADDR_BITS) return ST_DECODE_ERR;

  if (!legal(request->op, request->etype)) return ST_REQUEST_ERR;
  if (request->poison && (is_fetching(request->op) || is_posted(request->op))) return ST_REQUEST_ERR;
  if (is_fetching(request->op) && (request->addr & 63) % etype_bytes(request->etype))
    return ST_REQUEST_ERR;
  if (is_posted(request->op)) {
    int size = etype_bytes(request->etype);
    for (i = 0; i < LINE_BYTES; i += size)
      if (element_masked(request, i, size) < 0) return ST_REQUEST_ERR;
  }

  extent_word = model.extent[(request->addr >> EXTENT_LSB) & (NUM_EXTENTS - 1)];
  if (!((extent_word >> host) & 1)) return ST_ACCESS_ERR;
  if ((is_fetching(request->op) || is_posted(request->op)) && !((extent_word >> 8) & 1))
    return ST_ACCESS_ERR;
  return ST_OK;
}

/* OPERATIONS */
static uint64_t sign_extend(uint64_t value, int size) {
  int bits = 8 * size;
  if (bits == 64) return value;
  value &= (1ull << bits) - 1;
  if ((value >> (bits - 1)) & 1) value |= ~0ull << bits;
  return value;
}

static uint64_t int_minmax(uint64_t old, uint64_t operand, int size, int is_signed, int is_max) {
  int less;

  if (is_signed)
    less = (int64_t)sign_extend(operand, size) < (int64_t)sign_extend(old, size);
  else
    less = operand < old;
  if (is_max) return (!less && operand != old) ? operand : old;
  return less ? operand : old;
}

static uint64_t size_mask(int size) { return size == 8 ? ~0ull : (1ull << (8 * size)) - 1; }

/* One fetching op on an element of a plain, unpoisoned line. */
static unsigned fetching_op(cache_line_t *entry, const request_t *request, int *match) {
  int size = etype_bytes(request->etype);
  int offset = (int)(request->addr & 63);
  unsigned flags = 0;
  uint64_t old, operand, result;

  if (request->op == OP_CAS) {
    int other = offset ^ 32;
    int i;
    *match = memcmp(entry->data + offset, request->data + offset, size) == 0;
    if (*match)
      for (i = 0; i < size; i++) entry->data[offset + i] = request->data[other + i];
    return 0;
  }

  old = get_le(entry->data, offset, size);
  operand = get_le(request->data, offset, size);
  switch (request->op) {
    case OP_FETCH_ADD:
      result = (old + operand) & size_mask(size);
      break;
    case OP_FETCH_FADD:
      result = lam_fp_add(etype_fmt(request->etype), old, operand, &flags);
      break;
    case OP_SWAP:
      result = operand;
      break;
    default:
      if (request->etype == ET_F32 || request->etype == ET_F64)
        result = lam_fp_minmax(etype_fmt(request->etype), old, operand,
                               request->op == OP_FETCH_MAX, &flags);
      else
        result = int_minmax(old, operand, size, etype_signed(request->etype),
                            request->op == OP_FETCH_MAX);
      break;
  }
  put_le(entry->data, offset, size, result);
  return flags;
}

/* A posted op on an unpoisoned line. Returns the flags for the sticky register. */
static unsigned posted_op(cache_line_t *entry, const request_t *request) {
  int size = etype_bytes(request->etype);
  int count = LINE_BYTES / size;
  unsigned flags = 0;
  int i;

  /* The line accumulates even when the mask selects no element, and then
     needs a fold before any other request. */
  if (request->op == OP_FADD_P && request->etype != ET_F64 && model.combine)
    entry->acc_etype = request->etype;

  for (i = 0; i < count; i++) {
    int offset = i * size;
    uint64_t old, operand;

    if (element_masked(request, offset, size) != 1) continue;
    old = get_le(entry->data, offset, size);
    operand = get_le(request->data, offset, size);

    switch (request->op) {
      case OP_ADD_P:
        put_le(entry->data, offset, size, (old + operand) & size_mask(size));
        break;
      case OP_MIN_P:
      case OP_MAX_P:
        put_le(entry->data, offset, size,
               int_minmax(old, operand, size, etype_signed(request->etype),
                          request->op == OP_MAX_P));
        break;
      default:
        if (request->etype == ET_F64 || !model.combine) {
          put_le(entry->data, offset, size,
                 lam_fp_add(etype_fmt(request->etype), old, operand, &flags));
        } else {
          int narrow = etype_fmt(request->etype);
          int wide = acc_fmt(request->etype);
          uint64_t addend = lam_fp_convert(narrow, wide, operand, &flags);

          entry->acc_etype = request->etype;
          if (!((entry->touched >> i) & 1)) {
            entry->acc[i] = lam_fp_convert(narrow, wide, old, &flags);
            entry->touched |= 1u << i;
          }
          entry->acc[i] = lam_fp_add(wide, entry->acc[i], addend, &flags);
        }
        break;
    }
  }
  return flags;
}

static void set_response(svBitVecVal *rsp, int tag, int status, int poison, int match,
                         unsigned flags, const uint8_t *data) {
  memset(rsp, 0, RSP_WORDS * sizeof(svBitVecVal));
  if (data) vec_set_bytes(rsp, RSP_DATA_LSB, data, LINE_BYTES);
  vec_set(rsp, RSP_FLAGS_LSB, 5, flags);
  vec_set(rsp, RSP_GRANT_BIT, 1, 0);
  vec_set(rsp, RSP_MATCH_BIT, 1, (uint64_t)match);
  vec_set(rsp, RSP_POISON_BIT, 1, (uint64_t)poison);
  vec_set(rsp, RSP_STATUS_LSB, 3, (uint64_t)status);
  vec_set(rsp, RSP_TAG_LSB, 8, (uint64_t)tag);
}

/* Memory write of a WRITE miss, with the partial-strobe poison rule. */
static void memory_write(uint64_t line, const request_t *request) {
  mem_line_t *memory = mem_line(line);
  int full = 1, i;

  for (i = 0; i < LINE_BYTES; i++) {
    if (request->mask[i])
      memory->data[i] = request->data[i];
    else
      full = 0;
  }
  if (full) {
    memory->poison = request->poison;
    memory->unknown = 0;
  } else {
    memory->poison |= request->poison;
  }
}

/* GRANTS */
/* The grant comes from the record. A READ_S whose record comes nine or more cycles after its
   host was marked must have grant 0, and the scoreboard sets the marks of the record's cycle
   before it replays the record. */
static void take_grant(int host, uint64_t line, svBitVecVal *rsp) {
  if ((model.marked >> host) & 1) {
    model_error("READ_S of a marked host granted", line);
    return;
  }
  vec_set(rsp, RSP_GRANT_BIT, 1, 1);
}

/* DPI API */
void lam_model_reset(int combine, int half, int ecc, int cas128) {
  map_clear(&model.memory);
  map_clear(&model.lines);
  memset(&model, 0, sizeof(model));
  model.combine = combine != 0;
  model.half = half != 0;
  model.ecc = ecc != 0;
  model.cas128 = cas128 != 0;
}

void lam_model_set_bi(int enabled) { model.bi = enabled != 0; }

void lam_model_set_extent(int extent, int host_mask, int atomics_en) {
  model.extent[extent & (NUM_EXTENTS - 1)] =
      (uint16_t)((host_mask & 0xFF) | ((atomics_en & 1) << 8));
}

void lam_model_mem_write(const svBitVecVal *line, const svBitVecVal *data, int poison) {
  uint64_t address = line_arg(line);
  mem_line_t *memory = mem_line(address);
  cache_line_t *entry = map_find(&model.lines, address);

  vec_get_bytes(data, 0, memory->data, LINE_BYTES);
  memory->poison = poison != 0;
  memory->unknown = 0;
  if (entry) entry->valid = 0;
}

void lam_model_mem_read(const svBitVecVal *line, svBitVecVal *data, int *poison) {
  mem_line_t *memory = mem_line(line_arg(line));

  memset(data, 0, 16 * sizeof(svBitVecVal));
  vec_set_bytes(data, 0, memory->data, LINE_BYTES);
  *poison = memory->unknown ? 2 : memory->poison;
}

void lam_model_op(int host, const svBitVecVal *req, int miss, int mem_err, int grant,
                  svBitVecVal *rsp) {
  request_t request = unpack_request(req);
  uint64_t line = (request.addr >> 6) & ((1ull << LINE_ADDR_BITS) - 1);
  int status = check_request(host, &request);
  uint8_t ret[LINE_BYTES];
  cache_line_t *entry;
  unsigned flags = 0;
  int match = 0;
  int poisoned;

  host &= NUM_HOSTS - 1;
  memset(ret, 0, sizeof(ret));
  if (grant && (request.op != OP_READ_S || status != ST_OK)) {
    model_error("grant bit on a record that is not a READ_S taken in", line);
    grant = 0;
  }
  if (request.op == OP_FLUSH) {
    model_error("FLUSH replayed as an operation", line);
    set_response(rsp, request.tag, ST_REQUEST_ERR, 0, 0, 0, NULL);
    return;
  }
  if (status != ST_OK) {
    if (miss) model_error("request with an error status marked as a miss", line);
    set_response(rsp, request.tag, status, 0, 0, 0, NULL);
    return;
  }

  if (request.op == OP_EVICT) {
    if (miss) model_error("EVICT marked as a miss", line);
    set_response(rsp, request.tag, ST_OK, 0, 0, 0, NULL);
    return;
  }

  /* lines that do not allocate */
  if (miss && (request.op == OP_WRITE || request.op == OP_READ || request.op == OP_READ_S)) {
    entry = refill(line, MEM_OKAY);
    entry->valid = 0;
    if (request.op == OP_WRITE) {
      if (mem_err != MEM_ERROR) memory_write(line, &request);
      set_response(rsp, request.tag, mem_err == MEM_ERROR ? ST_MEM_ERR : ST_OK, 0, 0, 0, NULL);
    } else {
      mem_line_t *memory = mem_line(line);
      poisoned = memory->poison || memory->unknown || mem_err != MEM_OKAY;
      set_response(rsp, request.tag, mem_err == MEM_ERROR ? ST_MEM_ERR : ST_OK, poisoned, 0, 0,
                   memory->data);
      if (grant) take_grant(host, line, rsp);
    }
    return;
  }

  entry = miss ? refill(line, mem_err) : current(line);
  if (entry->acc_etype >= 0 && !(request.op == OP_FADD_P && request.etype == entry->acc_etype)) {
    model_error("accumulating line used without a fold", line);
    fold_line(entry);
  }
  poisoned = entry->poison;
  status = (miss && mem_err == MEM_ERROR) ? ST_MEM_ERR : ST_OK;

  switch (request.op) {
    case OP_READ:
    case OP_READ_S:
      memcpy(ret, entry->data, LINE_BYTES);
      flags = entry->sticky;
      entry->sticky = 0;
      break;

    case OP_WRITE: {
      int full = 1, i;
      for (i = 0; i < LINE_BYTES; i++) {
        if (request.mask[i])
          entry->data[i] = request.data[i];
        else
          full = 0;
      }
      if (request.poison)
        entry->poison = 1;
      else if (full)
        entry->poison = 0;
      poisoned = 0;
      break;
    }

    default:
      if (is_fetching(request.op)) {
        int size = etype_bytes(request.etype);
        int offset = (int)(request.addr & 63);
        memcpy(ret + offset, entry->data + offset, size);
        flags = entry->sticky;
        entry->sticky = 0;
        if (!poisoned) flags |= fetching_op(entry, &request, &match);
      } else {
        if (!poisoned) entry->sticky |= posted_op(entry, &request);
        entry->hosts |= 1u << (host & (NUM_HOSTS - 1));
      }
      break;
  }
  set_response(rsp, request.tag, status, poisoned, match, flags, ret);
  if (grant) take_grant(host, line, rsp);
}

/* TWO-LINE OPERATIONS */
int lam_model_check(int host, const svBitVecVal *req) {
  request_t request = unpack_request(req);
  return check_request(host & (NUM_HOSTS - 1), &request);
}

/* The probe takes the line like an atomic, with the fill on a miss, and
   changes nothing else. */
int lam_model_probe(int host, const svBitVecVal *req, int miss, int mem_err) {
  request_t request = unpack_request(req);
  uint64_t line = (request.addr >> 6) & ((1ull << LINE_ADDR_BITS) - 1);
  int size = etype_bytes(request.etype);
  int offset = (int)(request.addr & 63);
  cache_line_t *entry;
  int vote = LAM_VOTE_YES;

  (void)host;
  entry = miss ? refill(line, mem_err) : current(line);
  if (entry->acc_etype >= 0) {
    model_error("accumulating line probed without a fold", line);
    fold_line(entry);
  }
  if (miss && mem_err == MEM_ERROR)
    vote = LAM_VOTE_MEM_ERR;
  else if (request.op != OP_WRITE && entry->poison)
    vote = LAM_VOTE_POISON;
  else if (request.op == OP_CAS && memcmp(entry->data + offset, request.data + offset, size) != 0)
    vote = LAM_VOTE_COMPARE;
  return vote | (entry->poison ? LAM_VOTE_POISONED : 0);
}

/* Final slot of a WRITE or fetching half of an applied pair. The op is
   applied even to a line poisoned since the probe, and a CAS stores its new
   value. The op's own flags are left out on a poisoned line, as for a single
   op. */
void lam_model_pair_apply(int host, const svBitVecVal *req, svBitVecVal *rsp) {
  request_t request = unpack_request(req);
  uint64_t line = (request.addr >> 6) & ((1ull << LINE_ADDR_BITS) - 1);
  int size = etype_bytes(request.etype);
  int offset = (int)(request.addr & 63);
  cache_line_t *entry = current(line);
  uint8_t ret[LINE_BYTES];
  unsigned flags = 0;
  int poisoned = entry->poison;
  int match = 0;
  int i;

  (void)host;
  memset(ret, 0, sizeof(ret));
  if (entry->acc_etype >= 0) {
    model_error("accumulating line used by a pair half without a fold", line);
    fold_line(entry);
  }
  if (request.op == OP_WRITE) {
    int full = 1;
    for (i = 0; i < LINE_BYTES; i++) {
      if (request.mask[i])
        entry->data[i] = request.data[i];
      else
        full = 0;
    }
    if (request.poison)
      entry->poison = 1;
    else if (full)
      entry->poison = 0;
    poisoned = 0;
  } else {
    memcpy(ret + offset, entry->data + offset, size);
    flags = entry->sticky;
    entry->sticky = 0;
    if (request.op == OP_CAS) {
      for (i = 0; i < size; i++) entry->data[offset + i] = request.data[(offset ^ 32) + i];
      match = 1;
    } else {
      unsigned own = fetching_op(entry, &request, &match);
      if (!poisoned) flags |= own;
    }
  }
  set_response(rsp, request.tag, ST_OK, poisoned, match, flags, ret);
}

/* Element of the request in the line as it is, and the line's poison */
int lam_model_element(const svBitVecVal *req, svBitVecVal *data) {
  request_t request = unpack_request(req);
  uint64_t line = (request.addr >> 6) & ((1ull << LINE_ADDR_BITS) - 1);
  int size = etype_bytes(request.etype);
  int offset = (int)(request.addr & 63);
  cache_line_t *entry = current(line);

  memset(data, 0, 16 * sizeof(svBitVecVal));
  vec_set_bytes(data, 8 * offset, entry->data + offset, size);
  return entry->poison;
}

int lam_model_fold(const svBitVecVal *line) {
  return (int)fold_line(current(line_arg(line)));
}

int lam_model_writeback(const svBitVecVal *line, int flush) {
  uint64_t address = line_arg(line);
  cache_line_t *entry = current(address);
  mem_line_t *memory = mem_line(address);
  unsigned flags;
  int slice = (int)(address & 1);

  fold_line(entry);
  memcpy(memory->data, entry->data, LINE_BYTES);
  memory->poison = entry->poison;
  memory->unknown = 0;
  flags = entry->sticky;
  entry->sticky = 0;
  entry->wb_hosts = entry->hosts;
  entry->hosts = 0;
  if (!flush) {
    model.fflags[slice] |= flags;
    entry->valid = 0;
  }
  return (int)flags;
}

void lam_model_poison_wb(const svBitVecVal *line) {
  uint64_t address = line_arg(line);
  cache_line_t *entry = map_find(&model.lines, address);

  mem_line(address)->poison = 1;
  if (entry) {
    entry->valid = 0;
    entry->wb_hosts = 0;
  }
}

int lam_model_wb_hosts(const svBitVecVal *line) {
  cache_line_t *entry = map_find(&model.lines, line_arg(line));
  return entry ? (int)entry->wb_hosts : 0;
}

void lam_model_flag_set(int slice, int hosts) {
  model.failed[slice & (NUM_SLICES - 1)] |= (unsigned)hosts & 0xFFu;
}

int lam_model_flag(int slice) { return (int)model.failed[slice & (NUM_SLICES - 1)]; }

void lam_model_wb_error(const svBitVecVal *line, int reissue_failed) {
  uint64_t address = line_arg(line);
  mem_line_t *memory = mem_line(address);

  if (reissue_failed) {
    memory->unknown = 1;
    model.contained[address & 1] = 1;
  } else {
    memory->poison = 1;
  }
}

int lam_model_flush(int host, int slice, const svBitVecVal *req, int wb_err, int walk_flags,
                    svBitVecVal *rsp) {
  request_t request = unpack_request(req);
  int status = ST_OK;
  unsigned flags = 0;
  int done;

  host &= NUM_HOSTS - 1;
  slice &= NUM_SLICES - 1;
  if (request.op != OP_FLUSH) model_error("operation replayed as a FLUSH", request.addr >> 6);

  if (request.addr >> POOL_ADDR_BITS) {
    status = ST_DECODE_ERR;
  } else {
    flags = (unsigned)walk_flags & 0x1Fu;
    if (wb_err || ((model.failed[slice] >> host) & 1)) status = ST_MEM_ERR;
    model.failed[slice] &= ~(1u << host);
  }

  if (status != ST_OK) model.flush_status[host] = status;
  model.flush_rsp_flags[host] |= flags;
  model.flush_halves[host]++;
  done = model.flush_halves[host] == NUM_SLICES;
  if (done) {
    set_response(rsp, request.tag, model.flush_status[host], 0, 0, model.flush_rsp_flags[host],
                 NULL);
    model.flush_halves[host] = 0;
    model.flush_status[host] = ST_OK;
    model.flush_rsp_flags[host] = 0;
  } else {
    set_response(rsp, request.tag, status, 0, 0, flags, NULL);
  }
  return done;
}

int lam_model_line_state(const svBitVecVal *line, svBitVecVal *data, svBitVecVal *touched) {
  cache_line_t *entry = current(line_arg(line));
  mem_line_t *memory = mem_line(line_arg(line));
  int dirty = entry->poison != memory->poison || entry->sticky != 0 || entry->touched != 0 ||
              (!entry->poison && memcmp(entry->data, memory->data, LINE_BYTES) != 0);
  int state;
  int i;

  memset(data, 0, 32 * sizeof(svBitVecVal));
  touched[0] = entry->touched;
  if (entry->acc_etype < 0) {
    vec_set_bytes(data, 0, entry->data, LINE_BYTES);
  } else {
    int size = etype_bytes(entry->acc_etype);
    int slot = entry->acc_etype == ET_F32 ? 64 : 32;
    for (i = 0; i < LINE_BYTES / size; i++)
      vec_set(data, i * slot, slot,
              ((entry->touched >> i) & 1) ? entry->acc[i] : get_le(entry->data, i * size, size));
  }

  state = 1;
  if (dirty) state |= 2;
  if (entry->poison) state |= 4;
  if (entry->acc_etype >= 0) state |= 8 | (entry->acc_etype << 4);
  state |= (int)entry->sticky << 8;
  return state;
}

int lam_model_fflags(int slice) { return (int)model.fflags[slice & (NUM_SLICES - 1)]; }

int lam_model_error_count(void) { return model.errors; }

/* A record's effect on the holders of its line. Intake errors have none. */
void lam_model_record(int host, const svBitVecVal *line, int op, int status, int grant) {
  unsigned bit = 1u << (host & (NUM_HOSTS - 1));
  cache_line_t *entry;

  if (status == ST_DECODE_ERR || status == ST_ACCESS_ERR || status == ST_REQUEST_ERR) return;
  entry = cache_line(line_arg(line));
  if (op == OP_READ_S && grant) entry->holders |= bit;
  if (op == OP_EVICT) entry->holders &= ~bit;
  if (op == OP_WRITE || is_fetching(op) || is_posted(op)) entry->holders = 0;
}

void lam_model_bi_end(int host, const svBitVecVal *line) {
  cache_line_t *entry = map_find(&model.lines, line_arg(line));
  if (entry) entry->holders &= ~(1u << (host & (NUM_HOSTS - 1)));
}

int lam_model_holders(const svBitVecVal *line) {
  cache_line_t *entry = map_find(&model.lines, line_arg(line));
  return entry ? (int)entry->holders : 0;
}

void lam_model_mark(int host) { model.marked |= 1u << (host & (NUM_HOSTS - 1)); }

void lam_model_unmark(int hosts) { model.marked &= ~((unsigned)hosts & 0xFFu); }

int lam_model_marked(void) { return (int)model.marked; }
