// =============================================================================
// kin_model_arith.c : reference lane arithmetic in C float
// =============================================================================

#include <fenv.h>
#include <float.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"

#if defined(__x86_64__) || defined(__i386__)
#include <xmmintrin.h>
#endif

// Binary32 sums must come from exact IEEE float arithmetic, so refuse builds
// that could contract, reassociate or evaluate in wider precision.
#if defined(__FAST_MATH__)
#error "kin_model_arith.c must be compiled without -ffast-math"
#endif
#if FLT_EVAL_METHOD != 0
#error "kin_model_arith.c needs FLT_EVAL_METHOD 0 (SSE or equivalent)"
#endif

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Encodings
// -----------------------------------------------------------------------------
enum {
  DT_FP32  = 0,
  DT_BF16  = 1,
  DT_FP16  = 2,
  DT_E4M3  = 3,
  DT_E5M2  = 4,
  DT_INT32 = 5
};

enum {
  OP_SUM = 0,
  OP_MIN = 1,
  OP_MAX = 2
};

enum {
  STATUS_OK        = 0,
  STATUS_ROUNDING  = 1,
  STATUS_DENORMALS = 2,
  STATUS_ENCODING  = 3,
  STATUS_SIZE      = 4
};

#define MAX_BEAT_BYTES 128
#define TREE_INPUTS    8
#define PARTIALS       4
#define GROUP_CHILDREN 32
#define CANON32        0x7FC00000u

struct format {
  int      exp_bits;
  int      man_bits;
  int      bias;
  int      has_inf;
  uint32_t canonical_nan;
  uint32_t largest;
};

static const struct format FORMATS[5] = {
  {8, 23, 127, 1, 0x7FC00000u, 0x7F7FFFFFu},
  {8, 7,  127, 1, 0x7FC0u,     0x7F7Fu},
  {5, 10, 15,  1, 0x7E00u,     0x7BFFu},
  {4, 3,  7,   0, 0x7Fu,       0x7Eu},
  {5, 2,  15,  1, 0x7Eu,       0x7Bu}
};

static const int ELEM_BYTES[6] = {4, 2, 2, 1, 1, 4};

// -----------------------------------------------------------------------------
// Floating-point environment
// -----------------------------------------------------------------------------
static int check_environment(void) {
  if (fegetround() != FE_TONEAREST) {
    fprintf(stderr, "kin_model_arith: rounding mode is not round to nearest even\n");
    return STATUS_ROUNDING;
  }

#if defined(__x86_64__) || defined(__i386__)
  // MXCSR bit 15 flushes results and bit 6 treats subnormal inputs as zero
  unsigned int csr = _mm_getcsr();
  if (csr & 0x8040u) {
    fprintf(stderr, "kin_model_arith: MXCSR %#x has FTZ or DAZ set\n", csr);
    return STATUS_DENORMALS;
  }
  if (csr & 0x6000u) {
    fprintf(stderr, "kin_model_arith: MXCSR %#x rounding is not nearest\n", csr);
    return STATUS_ROUNDING;
  }
#elif defined(__aarch64__)
  uint64_t fpcr = __builtin_aarch64_get_fpcr64();
  if (fpcr & (1u << 24)) {
    fprintf(stderr, "kin_model_arith: FPCR flush-to-zero is set\n");
    return STATUS_DENORMALS;
  }
#else
#error "kin_model_arith.c has no denormal-mode check for this architecture"
#endif

  return STATUS_OK;
}

// -----------------------------------------------------------------------------
// Bit helpers
// -----------------------------------------------------------------------------
static int is_nan32(uint32_t bits) {
  return (bits & 0x7F800000u) == 0x7F800000u && (bits & 0x007FFFFFu) != 0;
}

static float to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static int64_t order_key(uint32_t bits) {
  if (bits & 0x80000000u) {
    return -(int64_t)(bits & 0x7FFFFFFFu) - 1;
  }
  return (int64_t)bits;
}

static uint32_t read_element(const svBitVecVal *words, int offset_bytes, int size) {
  uint32_t value = 0;
  for (int b = 0; b < size; b++) {
    int index = offset_bytes + b;
    uint32_t byte = (words[index / 4] >> (8 * (index % 4))) & 0xFFu;
    value |= byte << (8 * b);
  }
  return value;
}

// -----------------------------------------------------------------------------
// Widen to binary32
// -----------------------------------------------------------------------------
static uint32_t widen(int dtype, uint32_t raw) {
  if (dtype == DT_FP32 || dtype == DT_INT32) {
    return raw;
  }
  if (dtype == DT_BF16) {
    return raw << 16;
  }

  const struct format *f = &FORMATS[dtype];
  uint32_t exp_max   = (1u << f->exp_bits) - 1;
  uint32_t man_mask  = (1u << f->man_bits) - 1;
  uint32_t sign      = ((raw >> (f->exp_bits + f->man_bits)) & 1u) << 31;
  uint32_t exponent  = (raw >> f->man_bits) & exp_max;
  uint32_t mantissa  = raw & man_mask;
  int      man_shift = 23 - f->man_bits;

  if (exponent == exp_max && (f->has_inf || mantissa == man_mask)) {
    return sign | 0x7F800000u | (mantissa << man_shift);
  }

  if (exponent == 0) {
    if (mantissa == 0) {
      return sign;
    }
    int scale = 1 - f->bias;
    while (!(mantissa & (1u << f->man_bits))) {
      mantissa <<= 1;
      scale--;
    }
    return sign | ((uint32_t)(scale + 127) << 23) | ((mantissa & man_mask) << man_shift);
  }

  return sign | ((uint32_t)((int)exponent - f->bias + 127) << 23) | (mantissa << man_shift);
}

// -----------------------------------------------------------------------------
// Node operator
// -----------------------------------------------------------------------------
static uint32_t node_op(int dtype, int opcode, uint32_t left, uint32_t right) {
  if (dtype == DT_INT32) {
    int32_t a = (int32_t)left;
    int32_t b = (int32_t)right;
    if (opcode == OP_SUM) {
      return left + right;
    }
    if (opcode == OP_MIN) {
      return a <= b ? left : right;
    }
    return a >= b ? left : right;
  }

  if (is_nan32(left) || is_nan32(right)) {
    return CANON32;
  }

  if (opcode == OP_SUM) {
    uint32_t total = to_bits(to_float(left) + to_float(right));
    return is_nan32(total) ? CANON32 : total;
  }
  if (opcode == OP_MIN) {
    return order_key(left) <= order_key(right) ? left : right;
  }
  return order_key(left) >= order_key(right) ? left : right;
}

struct lane {
  uint32_t value;
  int      present;
};

static struct lane node(int dtype, int opcode, struct lane left, struct lane right) {
  if (!left.present) {
    return right;
  }
  if (!right.present) {
    return left;
  }
  struct lane out;
  out.value   = node_op(dtype, opcode, left.value, right.value);
  out.present = 1;
  return out;
}

static struct lane tree8(int dtype, int opcode, const struct lane *in) {
  struct lane a = node(dtype, opcode, in[0], in[1]);
  struct lane b = node(dtype, opcode, in[2], in[3]);
  struct lane c = node(dtype, opcode, in[4], in[5]);
  struct lane d = node(dtype, opcode, in[6], in[7]);
  return node(dtype, opcode, node(dtype, opcode, a, b), node(dtype, opcode, c, d));
}

static struct lane tree4(int dtype, int opcode, const struct lane *in) {
  struct lane a = node(dtype, opcode, in[0], in[1]);
  struct lane b = node(dtype, opcode, in[2], in[3]);
  return node(dtype, opcode, a, b);
}

// -----------------------------------------------------------------------------
// Pack from binary32
// -----------------------------------------------------------------------------
static uint32_t round_narrow(uint32_t x, const struct format *f) {
  uint32_t exp_max  = (1u << f->exp_bits) - 1;
  uint32_t man_mask = (1u << f->man_bits) - 1;
  uint32_t sign     = (x >> 31) << (f->exp_bits + f->man_bits);
  uint32_t biased   = (x >> 23) & 0xFFu;
  uint32_t fraction = x & 0x007FFFFFu;

  if (biased == 0xFFu) {
    if (fraction) {
      return f->canonical_nan;
    }
    return f->has_inf ? sign | (exp_max << f->man_bits) : sign | f->largest;
  }
  if (biased == 0 && fraction == 0) {
    return sign;
  }

  // Exact value is mantissa * 2^scale
  uint64_t mantissa = biased ? (fraction | 0x00800000u) : fraction;
  int      scale    = biased ? (int)biased - 150 : -149;
  int      lead     = scale + 63 - __builtin_clzll(mantissa);
  int      emin     = 1 - f->bias;
  int      quantum  = (lead > emin ? lead : emin) - f->man_bits;
  int      shift    = quantum - scale;
  uint64_t rounded;

  if (shift <= 0) {
    rounded = mantissa << -shift;
  } else if (shift > 40) {
    rounded = 0;
  } else {
    uint64_t remainder = mantissa & ((1ull << shift) - 1);
    uint64_t half      = 1ull << (shift - 1);
    rounded = mantissa >> shift;
    if (remainder > half || (remainder == half && (rounded & 1))) {
      rounded++;
    }
  }

  if (rounded >> (f->man_bits + 1)) {
    rounded >>= 1;
    quantum++;
  }

  uint32_t exponent = 0;
  uint32_t field    = (uint32_t)rounded;
  if (rounded >> f->man_bits) {
    exponent = (uint32_t)(quantum + f->man_bits + f->bias);
    field    = (uint32_t)rounded & man_mask;
  }

  if (f->has_inf && exponent >= exp_max) {
    return sign | (exp_max << f->man_bits);
  }
  if (!f->has_inf && (exponent > exp_max || (exponent == exp_max && field == man_mask))) {
    return sign | f->largest;
  }
  return sign | (exponent << f->man_bits) | field;
}

static uint32_t pack(int dtype, uint32_t wide) {
  if (dtype == DT_INT32) {
    return wide;
  }
  if (dtype == DT_FP32) {
    return is_nan32(wide) ? CANON32 : wide;
  }
  return round_narrow(wide, &FORMATS[dtype]);
}

static void pack_beat(int dtype, int beat_bytes, int valid_bytes, const struct lane *lanes,
                      svBitVecVal *result) {
  uint8_t bytes[MAX_BEAT_BYTES];
  int     size = ELEM_BYTES[dtype];

  memset(bytes, 0, sizeof bytes);
  for (int k = 0; k < beat_bytes / size; k++) {
    if (!lanes[k].present) {
      continue;
    }
    uint32_t element = pack(dtype, lanes[k].value);
    for (int b = 0; b < size; b++) {
      bytes[k * size + b] = (uint8_t)(element >> (8 * b));
    }
  }

  for (int w = 0; w < beat_bytes / 4; w++) {
    uint32_t word = 0;
    for (int b = 0; b < 4; b++) {
      int index = 4 * w + b;
      if (index < valid_bytes) {
        word |= (uint32_t)bytes[index] << (8 * b);
      }
    }
    result[w] = word;
  }
}

// -----------------------------------------------------------------------------
// Argument checks
// -----------------------------------------------------------------------------
static int check_arguments(int dtype, int opcode, int beat_bytes, int valid_bytes) {
  int status = check_environment();
  if (status != STATUS_OK) {
    return status;
  }
  if (dtype < DT_FP32 || dtype > DT_INT32 || opcode < OP_SUM || opcode > OP_MAX) {
    return STATUS_ENCODING;
  }
  if (beat_bytes < 32 || beat_bytes > MAX_BEAT_BYTES || beat_bytes % 32 != 0) {
    return STATUS_SIZE;
  }
  if (valid_bytes < 0 || valid_bytes > beat_bytes) {
    return STATUS_SIZE;
  }
  return STATUS_OK;
}

static void tree_lanes(int dtype, int opcode, int beat_bytes, uint32_t present,
                       const svBitVecVal *operands, struct lane *out) {
  int size        = ELEM_BYTES[dtype];
  int beat_words  = beat_bytes / 4;
  int lanes       = beat_bytes / size;

  for (int k = 0; k < lanes; k++) {
    struct lane in[TREE_INPUTS];
    for (int c = 0; c < TREE_INPUTS; c++) {
      in[c].present = (present >> c) & 1u;
      in[c].value   = 0;
      if (in[c].present) {
        in[c].value = widen(dtype, read_element(operands + c * beat_words, k * size, size));
      }
    }
    out[k] = tree8(dtype, opcode, in);
  }
  for (int k = lanes; k < beat_bytes; k++) {
    out[k].value   = 0;
    out[k].present = 0;
  }
}

// -----------------------------------------------------------------------------
// DPI entry points
// -----------------------------------------------------------------------------
int kin_arith_tree_c(int dtype, int opcode, int beat_bytes, int present,
                     const svBitVecVal *operands, svBitVecVal *wide, svBitVecVal *wide_present) {
  int status = check_arguments(dtype, opcode, beat_bytes, beat_bytes);
  if (status != STATUS_OK) {
    return status;
  }

  struct lane lanes[MAX_BEAT_BYTES];
  tree_lanes(dtype, opcode, beat_bytes, (uint32_t)present & 0xFFu, operands, lanes);

  for (int w = 0; w < beat_bytes / 32; w++) {
    wide_present[w] = 0;
  }
  for (int k = 0; k < beat_bytes; k++) {
    wide[k] = lanes[k].value;
    wide_present[k / 32] |= (uint32_t)lanes[k].present << (k % 32);
  }
  return STATUS_OK;
}

int kin_arith_combine_c(int dtype, int opcode, int beat_bytes, int present,
                        const svBitVecVal *partials, int valid_bytes, svBitVecVal *result) {
  int status = check_arguments(dtype, opcode, beat_bytes, valid_bytes);
  if (status != STATUS_OK) {
    return status;
  }

  struct lane lanes[MAX_BEAT_BYTES];
  int         count = beat_bytes / ELEM_BYTES[dtype];
  for (int k = 0; k < count; k++) {
    struct lane in[PARTIALS];
    for (int p = 0; p < PARTIALS; p++) {
      in[p].present = (present >> p) & 1;
      in[p].value   = partials[p * beat_bytes + k];
    }
    lanes[k] = tree4(dtype, opcode, in);
  }
  pack_beat(dtype, beat_bytes, valid_bytes, lanes, result);
  return STATUS_OK;
}

int kin_arith_reduce_c(int dtype, int opcode, int beat_bytes, const svBitVecVal *present,
                       const svBitVecVal *operands, int valid_bytes, svBitVecVal *result) {
  int status = check_arguments(dtype, opcode, beat_bytes, valid_bytes);
  if (status != STATUS_OK) {
    return status;
  }

  struct lane rows[GROUP_CHILDREN / TREE_INPUTS][MAX_BEAT_BYTES];
  for (int r = 0; r < GROUP_CHILDREN / TREE_INPUTS; r++) {
    uint32_t mask = (present[0] >> (TREE_INPUTS * r)) & 0xFFu;
    tree_lanes(dtype, opcode, beat_bytes, mask, operands + r * TREE_INPUTS * (beat_bytes / 4), rows[r]);
  }

  struct lane lanes[MAX_BEAT_BYTES];
  int         count = beat_bytes / ELEM_BYTES[dtype];
  for (int k = 0; k < count; k++) {
    struct lane in[PARTIALS];
    for (int p = 0; p < PARTIALS; p++) {
      in[p] = rows[p][k];
    }
    lanes[k] = tree4(dtype, opcode, in);
  }
  pack_beat(dtype, beat_bytes, valid_bytes, lanes, result);
  return STATUS_OK;
}

#ifdef __cplusplus
}
#endif
