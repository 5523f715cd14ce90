#!/usr/bin/env python3
# =============================================================================
# gen_datapath_vectors.py : datapath and combiner test vectors
# =============================================================================

import argparse
import collections
import pathlib
import random
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

# -----------------------------------------------------------------------------
# Encodings and sizes
# -----------------------------------------------------------------------------
DT_FP32 = 0
DT_BF16 = 1
DT_FP16 = 2
DT_E4M3 = 3
DT_E5M2 = 4
DT_INT32 = 5
DTYPES = (DT_FP32, DT_BF16, DT_FP16, DT_E4M3, DT_E5M2, DT_INT32)
DTYPE_NAMES = ("fp32", "bf16", "fp16", "e4m3", "e5m2", "int32")

OP_SUM = 0
OP_MIN = 1
OP_MAX = 2
OPCODES = (OP_SUM, OP_MIN, OP_MAX)

BEAT_BYTES = 128
LANES = 128
CHILDREN = 8
PARTIALS = 4
GROUP_CHILDREN = 32

ELEM_BYTES = {DT_FP32: 4, DT_BF16: 2, DT_FP16: 2, DT_E4M3: 1, DT_E5M2: 1, DT_INT32: 4}

CANON32 = 0x7FC00000
CANON_OUT = {DT_FP32: 0x7FC00000, DT_BF16: 0x7FC0, DT_FP16: 0x7E00, DT_E4M3: 0x7F, DT_E5M2: 0x7E}

# Field layout per format: exponent bits, mantissa bits, bias, has infinity
FORMATS = {
    DT_FP32: (8, 23, 127, True),
    DT_BF16: (8, 7, 127, True),
    DT_FP16: (5, 10, 15, True),
    DT_E4M3: (4, 3, 7, False),
    DT_E5M2: (5, 2, 15, True),
}

ML_TYPES = {DT_E4M3: ml_dtypes.float8_e4m3fn, DT_E5M2: ml_dtypes.float8_e5m2}

# Capacities of the testbench memories
MAX_DP_CASES = 6144
MAX_CB_CASES = 2048
MAX_GR_CASES = 512


def lanes_of(dtype):
    return BEAT_BYTES // ELEM_BYTES[dtype]


# -----------------------------------------------------------------------------
# Binary32 helpers
# -----------------------------------------------------------------------------
def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def to_sf32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def order_key(bits):
    # Maps binary32 bits onto integers in IEEE total order, so -0 sorts below +0
    if bits & 0x80000000:
        return -(bits & 0x7FFFFFFF) - 1
    return bits


def signed32(bits):
    return bits - (1 << 32) if bits & 0x80000000 else bits


def scaled32(bits):
    # Finite binary32 value as a signed integer count of 2^-149
    biased = (bits >> 23) & 0xFF
    mantissa = (bits & 0x7FFFFF) | (0x800000 if biased else 0)
    value = mantissa << max(biased - 1, 0)
    return -value if bits & 0x80000000 else value


def is_tie(scaled, man_bits, emin):
    scaled = abs(scaled)
    if scaled == 0:
        return False
    shift = max(scaled.bit_length() - 150, emin) - man_bits + 149
    return shift > 0 and scaled & ((1 << shift) - 1) == 1 << (shift - 1)


# -----------------------------------------------------------------------------
# Coverage counters
# -----------------------------------------------------------------------------
EVENTS = collections.Counter()

REQUIRED_EVENTS = (
    [(d, "nan") for d in DTYPES[:5]]
    + [(d, e) for d in DTYPES[:5] for e in ("negative zero", "subnormal out", "cancel", "binary32 add tie")]
    + [(d, "tie") for d in (DT_BF16, DT_FP16, DT_E4M3, DT_E5M2)]
    + [(d, "infinity") for d in (DT_FP32, DT_BF16, DT_FP16, DT_E5M2)]
    + [(DT_E4M3, "saturated"), (DT_INT32, "wrap")]
    + [(d, f"single child {c}") for d in DTYPES for c in range(8)]
    + [(d, "partial beat") for d in DTYPES]
)


def count_pack_events(dtype, wide, out):
    if dtype == DT_INT32:
        return
    exp_bits, man_bits, bias, has_inf = FORMATS[dtype]
    width = 1 + exp_bits + man_bits
    exp_max = (1 << exp_bits) - 1
    for x, y in zip(wide, out):
        magnitude = y & ((1 << (width - 1)) - 1)
        if is_nan32(x):
            EVENTS[dtype, "nan"] += 1
            continue
        if dtype != DT_FP32 and (x & 0x7F800000) != 0x7F800000 and is_tie(scaled32(x), man_bits, 1 - bias):
            EVENTS[dtype, "tie"] += 1
        if has_inf and magnitude == exp_max << man_bits:
            EVENTS[dtype, "infinity"] += 1
        if y == 1 << (width - 1):
            EVENTS[dtype, "negative zero"] += 1
        if 0 < magnitude < 1 << man_bits:
            EVENTS[dtype, "subnormal out"] += 1


def count_sum_events(dtype, left, right, total):
    if dtype == DT_INT32:
        if not -(1 << 31) <= signed32(left) + signed32(right) < 1 << 31:
            EVENTS[dtype, "wrap"] += 1
        return
    if (left | right) & 0x7FFFFFFF and not total & 0x7FFFFFFF:
        EVENTS[dtype, "cancel"] += 1
    if (left & 0x7F800000) != 0x7F800000 and (right & 0x7F800000) != 0x7F800000:
        if is_tie(scaled32(left) + scaled32(right), 23, -126):
            EVENTS[dtype, "binary32 add tie"] += 1


# -----------------------------------------------------------------------------
# Widening to binary32
# -----------------------------------------------------------------------------
def widen_lanes(dtype, beat):
    lanes = lanes_of(dtype)
    size = ELEM_BYTES[dtype]
    raw = [int.from_bytes(beat[k * size:(k + 1) * size], "little") for k in range(lanes)]

    if dtype in (DT_FP32, DT_INT32):
        return raw

    if dtype == DT_BF16:
        wide = [from_sf(sf.bf16_to_f32(sf.BFloat16.from_bytes(x.to_bytes(2, "big")))) for x in raw]
        check = np.array(raw, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float32)
        cross_check_widen(dtype, raw, wide, check.view(np.uint32))
        return wide

    if dtype == DT_FP16:
        wide = [from_sf(sf.f16_to_f32(sf.Float16.from_bytes(x.to_bytes(2, "big")))) for x in raw]
        check = np.array(raw, dtype=np.uint16).view(np.float16).astype(np.float32)
        cross_check_widen(dtype, raw, wide, check.view(np.uint32))
        return wide

    array = np.frombuffer(bytes(beat[:lanes]), dtype=np.uint8).view(ML_TYPES[dtype])
    return [int(x) for x in array.astype(np.float32).view(np.uint32)]


def cross_check_widen(dtype, raw, wide, check):
    for element, first, second in zip(raw, wide, check):
        second = int(second)
        if is_nan32(first) and is_nan32(second):
            continue
        if first != second:
            sys.exit(f"widen disagreement {DTYPE_NAMES[dtype]} {element:#x}: {first:#010x} {second:#010x}")


# -----------------------------------------------------------------------------
# Node operator
# -----------------------------------------------------------------------------
def node_op(dtype, opcode, left, right):
    if left is None:
        return right
    if right is None:
        return left

    if dtype == DT_INT32:
        if opcode == OP_SUM:
            count_sum_events(dtype, left, right, 0)
            return (left + right) & 0xFFFFFFFF
        if opcode == OP_MIN:
            return left if signed32(left) <= signed32(right) else right
        return left if signed32(left) >= signed32(right) else right

    if is_nan32(left) or is_nan32(right):
        return CANON32

    if opcode == OP_SUM:
        total = from_sf(sf.f32_add(to_sf32(left), to_sf32(right)))
        count_sum_events(dtype, left, right, total)
        return CANON32 if is_nan32(total) else total
    if opcode == OP_MIN:
        return left if order_key(left) <= order_key(right) else right
    return left if order_key(left) >= order_key(right) else right


def tree8(dtype, opcode, values):
    level = list(values)
    while len(level) > 1:
        level = [node_op(dtype, opcode, level[2 * k], level[2 * k + 1]) for k in range(len(level) // 2)]
    return level[0]


# -----------------------------------------------------------------------------
# Pack from binary32
# -----------------------------------------------------------------------------
def pack_lanes(dtype, wide):
    if dtype == DT_INT32:
        return list(wide)
    if dtype == DT_FP32:
        return [CANON32 if is_nan32(x) else x for x in wide]

    out = []
    if dtype in (DT_BF16, DT_FP16):
        for x in wide:
            if is_nan32(x):
                out.append(CANON_OUT[dtype])
            elif dtype == DT_BF16:
                out.append(from_sf(sf.f32_to_bf16(to_sf32(x))))
            else:
                out.append(from_sf(sf.f32_to_f16(to_sf32(x))))
        numeric = np.array(wide, dtype=np.uint32).view(np.float32)
        with np.errstate(invalid="ignore", over="ignore"):
            if dtype == DT_BF16:
                check = numeric.astype(ml_dtypes.bfloat16).view(np.uint16)
            else:
                check = numeric.astype(np.float16).view(np.uint16)
        for x, first, second in zip(wide, out, check):
            if not is_nan32(x) and first != int(second):
                sys.exit(f"pack disagreement {DTYPE_NAMES[dtype]} {x:#010x}: {first:#x} {int(second):#x}")
        return out

    # ml-dtypes turns an E4M3 overflow into NaN rather than saturating, so every
    # non-NaN input that comes back as NaN is replaced by 448 with its sign here.
    numeric = np.array(wide, dtype=np.uint32).view(np.float32)
    with np.errstate(invalid="ignore", over="ignore"):
        narrow = numeric.astype(ML_TYPES[dtype]).view(np.uint8)
    for x, y in zip(wide, narrow):
        y = int(y)
        if is_nan32(x):
            out.append(CANON_OUT[dtype])
        elif dtype == DT_E4M3 and (y & 0x7F) == 0x7F:
            EVENTS[dtype, "saturated"] += 1
            out.append(((x >> 24) & 0x80) | 0x7E)
        else:
            out.append(y)
    return out


def pack_beat(dtype, wide, present, valid_bytes):
    size = ELEM_BYTES[dtype]
    beat = bytearray(BEAT_BYTES)
    if present:
        packed = pack_lanes(dtype, wide)
        count_pack_events(dtype, wide, packed)
        for k, element in enumerate(packed):
            beat[k * size:(k + 1) * size] = element.to_bytes(size, "little")
    for k in range(valid_bytes, BEAT_BYTES):
        beat[k] = 0
    return beat


# -----------------------------------------------------------------------------
# Reference reductions
# -----------------------------------------------------------------------------
def reduce_tree(dtype, opcode, present, operands):
    lanes = lanes_of(dtype)
    columns = [widen_lanes(dtype, operands[c]) if present >> c & 1 else None for c in range(CHILDREN)]
    wide = []
    for k in range(lanes):
        wide.append(tree8(dtype, opcode, [None if col is None else col[k] for col in columns]))
    return wide


def combine(dtype, opcode, present, partials):
    lanes = lanes_of(dtype)
    wide = []
    for k in range(lanes):
        values = [partials[p][k] if present >> p & 1 else None for p in range(PARTIALS)]
        wide.append(tree4(dtype, opcode, values))
    return wide


def tree4(dtype, opcode, values):
    low = node_op(dtype, opcode, values[0], values[1])
    high = node_op(dtype, opcode, values[2], values[3])
    return node_op(dtype, opcode, low, high)


def reduce_group(dtype, opcode, present, operands):
    partials = []
    row_present = 0
    for row in range(GROUP_CHILDREN // CHILDREN):
        mask = (present >> (CHILDREN * row)) & 0xFF
        if mask:
            row_present |= 1 << row
            row_operands = operands[CHILDREN * row:CHILDREN * (row + 1)]
            partials.append(reduce_tree(dtype, opcode, mask, row_operands))
        else:
            partials.append(None)
    return combine(dtype, opcode, row_present, partials), row_present


# -----------------------------------------------------------------------------
# Element sources
# -----------------------------------------------------------------------------
class Source:
    def __init__(self, rng, dtype):
        self.rng = rng
        self.dtype = dtype
        if dtype != DT_INT32:
            self.exp_bits, self.man_bits, self.bias, self.has_inf = FORMATS[dtype]
            self.width = 1 + self.exp_bits + self.man_bits
            self.exp_max = (1 << self.exp_bits) - 1

    def encode(self, sign, exponent, mantissa):
        return (sign << (self.width - 1)) | (exponent << self.man_bits) | mantissa

    def max_finite_exp(self):
        return self.exp_max if not self.has_inf else self.exp_max - 1

    def is_nan(self, bits):
        exponent = (bits >> self.man_bits) & self.exp_max
        mantissa = bits & ((1 << self.man_bits) - 1)
        if self.has_inf:
            return exponent == self.exp_max and mantissa != 0
        return exponent == self.exp_max and mantissa == (1 << self.man_bits) - 1

    def random_bits(self):
        return self.rng.getrandbits(ELEM_BYTES[self.dtype] * 8)

    def normal(self, exponent=None):
        if exponent is None:
            exponent = self.rng.randint(1, self.max_finite_exp())
        mantissa = self.rng.getrandbits(self.man_bits)
        value = self.encode(self.rng.getrandbits(1), exponent, mantissa)
        return value if not self.is_nan(value) else value - 1

    def subnormal(self):
        return self.encode(self.rng.getrandbits(1), 0, self.rng.randint(1, (1 << self.man_bits) - 1))

    def specials(self):
        mask = (1 << self.man_bits) - 1
        top = self.max_finite_exp()
        values = [0, self.encode(1, 0, 0), 1, self.encode(1, 0, 1), mask, self.encode(1, 0, mask),
                  self.encode(0, 1, 0), self.encode(1, 1, 0), self.encode(0, self.bias, 0)]
        largest = self.encode(0, top, mask if self.has_inf else mask - 1)
        values += [largest, largest | (1 << (self.width - 1))]
        if self.has_inf:
            values += [self.encode(0, self.exp_max, 0), self.encode(1, self.exp_max, 0)]
            payloads = (1, mask, 1 << (self.man_bits - 1))
            values += [self.encode(s, self.exp_max, m) for s in (0, 1) for m in payloads]
        else:
            values += [self.encode(0, self.exp_max, mask), self.encode(1, self.exp_max, mask)]
        return values

    def int_value(self, style):
        rng = self.rng
        if style == "overflow":
            return rng.choice([0x7FFFFFFF - rng.randint(0, 1 << 20), 0x80000000 + rng.randint(0, 1 << 20)])
        if style == "specials" and rng.random() < 0.6:
            return rng.choice([0, 1, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x80000001, 0x7FFFFFFE])
        if rng.random() < 0.4:
            return rng.randint(-1000, 1000) & 0xFFFFFFFF
        return rng.getrandbits(32)

    def value(self, style, centre):
        if self.dtype == DT_INT32:
            return self.int_value(style)
        rng = self.rng
        if style == "uniform":
            return self.random_bits()
        if style == "specials" and rng.random() < 0.5:
            return rng.choice(self.specials())
        if style == "subnormal":
            choice = rng.random()
            if choice < 0.6:
                return self.subnormal()
            if choice < 0.9:
                return self.normal(rng.randint(1, min(3, self.max_finite_exp())))
            return rng.choice([0, 1 << (self.width - 1)])
        if style == "overflow":
            top = self.max_finite_exp()
            value = self.normal(rng.randint(max(1, top - 1), top))
            return value & ~(1 << (self.width - 1)) if centre & 1 else value
        if style == "infnan":
            choice = rng.random()
            if choice < 0.45:
                return rng.choice(self.specials()[-6:])
            if choice < 0.6:
                return self.subnormal()
        exponent = min(max(1, centre + rng.randint(-2, 2)), self.max_finite_exp())
        return self.normal(exponent)

    def near_negation(self, value):
        # Opposite sign and within a few units in the last place, so the pair
        # cancels to a small residue with a long normalisation shift
        sign = 1 << (ELEM_BYTES[self.dtype] * 8 - 1)
        if self.dtype == DT_INT32:
            return (-value + self.rng.randint(-3, 3)) & 0xFFFFFFFF
        magnitude = (value & (sign - 1)) + self.rng.randint(-3, 3)
        if magnitude < 0 or self.is_nan(magnitude) or magnitude >> self.man_bits >= self.exp_max:
            magnitude = value & (sign - 1)
        return (value & sign) ^ sign | magnitude

    def centre(self):
        if self.dtype == DT_INT32:
            return self.rng.getrandbits(1)
        return self.rng.randint(1, self.max_finite_exp())


STYLES = ("clustered", "clustered", "cancel", "specials", "uniform", "subnormal", "overflow", "infnan")
TIE_PLACES = ((0, 1, 0x03), (0, 4, 0x11), (7, 0, 0x81), (2, 3, 0xFF))
PARTIAL_STYLES = ("ties", "ties", "widened", "clustered", "specials", "uniform", "subnormal", "overflow")


def element_bytes(dtype, value):
    return value.to_bytes(ELEM_BYTES[dtype], "little")


def random_beat(source, style):
    dtype = source.dtype
    centre = source.centre()
    beat = bytearray()
    for _ in range(lanes_of(dtype)):
        beat += element_bytes(dtype, source.value(style, centre))
    return beat


def styled_operands(source, style, count):
    # One shared centre keeps the children of a lane within a few binades, which
    # exercises carries and cancellation far more often than independent draws.
    dtype = source.dtype
    centre = source.centre()
    beats = [bytearray() for _ in range(count)]
    for _ in range(lanes_of(dtype)):
        previous = 0
        for c in range(count):
            if style == "cancel" and c % 2:
                value = source.near_negation(previous)
            else:
                value = source.value(style, centre)
            beats[c] += element_bytes(dtype, value)
            previous = value
    return beats


def random_bytes(rng, dtype):
    choice = rng.random()
    if choice < 0.6:
        return BEAT_BYTES
    size = ELEM_BYTES[dtype]
    if choice < 0.9 or size == 1:
        return size * rng.randint(1, BEAT_BYTES // size - 1)
    return rng.randint(1, BEAT_BYTES - 1)


def random_mask(rng, width):
    choice = rng.random()
    if choice < 0.4:
        return (1 << width) - 1
    if choice < 0.6:
        return 1 << rng.randrange(width)
    return rng.getrandbits(width)


# -----------------------------------------------------------------------------
# Directed lane contents
# -----------------------------------------------------------------------------
def signed_zero_operands(source, case_index):
    dtype = source.dtype
    negative_zero = 1 << (ELEM_BYTES[dtype] * 8 - 1)
    beats = [bytearray() for _ in range(CHILDREN)]
    for k in range(lanes_of(dtype)):
        pattern = (case_index * lanes_of(dtype) + k) & 0xFF
        for c in range(CHILDREN):
            beats[c] += element_bytes(dtype, negative_zero if pattern >> c & 1 else 0)
    return beats


def tie_operands(source, first_child, second_child):
    # The second child holds exactly half a unit in the last place of the
    # first, and every other child is +0. For the narrow types the binary32 sum
    # is exact and the pack sees the tie; for FP32 the addition rounds it.
    dtype = source.dtype
    rng = source.rng
    beats = [bytearray() for _ in range(CHILDREN)]
    for _ in range(lanes_of(dtype)):
        exponent = rng.randint(source.man_bits + 2, source.max_finite_exp() - 1)
        first = source.normal(exponent)
        half = source.encode(first >> (source.width - 1), exponent - source.man_bits - 1, 0)
        if rng.random() < 0.3:
            half ^= 1 << (source.width - 1)
        values = [0] * CHILDREN
        values[first_child] = first
        values[second_child] = half
        for c in range(CHILDREN):
            beats[c] += element_bytes(dtype, values[c])
    return beats


def saturation_operands(source):
    dtype = source.dtype
    rng = source.rng
    mask = (1 << source.man_bits) - 1
    top = source.max_finite_exp()
    largest = source.encode(0, top, mask if source.has_inf else mask - 1)
    sign = 1 << (source.width - 1)
    beats = [bytearray() for _ in range(CHILDREN)]
    for _ in range(lanes_of(dtype)):
        negative = sign if rng.random() < 0.5 else 0
        values = [largest | negative]
        for _ in range(CHILDREN - 1):
            choice = rng.random()
            if choice < 0.3:
                values.append(largest | negative)
            elif choice < 0.7:
                values.append(source.normal(rng.randint(top - source.man_bits - 2, top)) & ~sign | negative)
            else:
                values.append(0)
        for c in range(CHILDREN):
            beats[c] += element_bytes(dtype, values[c])
    return beats


def int_wrap_operands(source):
    rng = source.rng
    beats = [bytearray() for _ in range(CHILDREN)]
    pairs = [(0x7FFFFFFF, 1), (0x80000000, 0xFFFFFFFF), (0x7FFFFFFF, 0x7FFFFFFF), (0x80000000, 0x80000000)]
    for k in range(lanes_of(DT_INT32)):
        if k < len(pairs):
            values = list(pairs[k]) + [0] * (CHILDREN - 2)
        else:
            values = [source.int_value("overflow") for _ in range(CHILDREN)]
        for c in range(CHILDREN):
            beats[c] += element_bytes(DT_INT32, values[c])
    return beats


# -----------------------------------------------------------------------------
# Partial sources for the combiner
# -----------------------------------------------------------------------------
def tie_partial(rng, dtype):
    # Builds a binary32 value on or next to a rounding boundary of the output
    # format: an exact tie, one binary32 step either side, or the overflow edge.
    exp_bits, man_bits, bias, has_inf = FORMATS[dtype]
    drop = 23 - man_bits
    half = 1 << (drop - 1)
    sign = rng.getrandbits(1) << 31
    choice = rng.random()

    if choice < 0.2:
        top = (1 << exp_bits) - 2 if has_inf else (1 << exp_bits) - 1
        largest = (1 << man_bits) - 1 if has_inf else (1 << man_bits) - 2
        base = ((top - bias + 127) << 23) | (largest << drop)
        return sign | (base + rng.choice([0, half, half - 1, half + 1, 1 << drop, 3 * half]))

    if choice < 0.5:
        step = 1 - bias - man_bits - 1
        tie = (2 * rng.randrange(1 << man_bits) + 1) * 2.0 ** step
        bits = int(np.array([tie], dtype=np.float32).view(np.uint32)[0])
        return sign | (bits + rng.choice([0, 0, 1, -1]))

    exponent = rng.randint(128 - bias, 127 - bias + (1 << exp_bits) - 2)
    mantissa = rng.getrandbits(man_bits) << drop
    return sign | (((exponent << 23) | mantissa) + rng.choice([half, half, half - 1, half + 1]))


def partial_centre(rng, dtype):
    if dtype in (DT_FP32, DT_INT32):
        return rng.randint(1, 254)
    exp_bits, man_bits, bias, _ = FORMATS[dtype]
    return min(254, max(1, rng.randint(127 - bias - man_bits - 2, 128 - bias + (1 << exp_bits))))


def partial_lanes(rng, dtype, style):
    lanes = lanes_of(dtype)
    if dtype == DT_INT32:
        source = Source(rng, DT_INT32)
        return [source.int_value(style) for _ in range(LANES)]

    if style == "widened":
        beat = random_beat(Source(rng, dtype), rng.choice(["clustered", "specials", "overflow", "subnormal"]))
        return widen_lanes(dtype, beat) + [rng.getrandbits(32) for _ in range(LANES - lanes)]

    if style == "ties" and dtype != DT_FP32:
        return [tie_partial(rng, dtype) for _ in range(LANES)]

    source = Source(rng, DT_FP32)
    centre = partial_centre(rng, dtype)
    return [source.value(style, centre) for _ in range(LANES)]


# -----------------------------------------------------------------------------
# Case builders
# -----------------------------------------------------------------------------
class Writer:
    def __init__(self):
        self.dp = []
        self.cb = []
        self.gr = []

    def datapath(self, dtype, opcode, present, valid_bytes, operands):
        wide = reduce_tree(dtype, opcode, present, operands)
        result = pack_beat(dtype, wide, present, valid_bytes)
        wide_present = ((1 << lanes_of(dtype)) - 1) if present else 0
        lanes = [0 if x is None else x for x in wide] + [0] * (LANES - len(wide))
        EVENTS[dtype, "datapath", opcode] += 1
        if present and present & (present - 1) == 0:
            EVENTS[dtype, f"single child {present.bit_length() - 1}"] += 1
        if valid_bytes < BEAT_BYTES:
            EVENTS[dtype, "partial beat"] += 1
        self.dp.append((dtype, opcode, present, valid_bytes, operands, result, lanes, wide_present))

    def combiner(self, dtype, opcode, present, valid_bytes, partials):
        wide = combine(dtype, opcode, present, partials)
        result = pack_beat(dtype, wide, present, valid_bytes)
        EVENTS[dtype, "combiner", opcode] += 1
        self.cb.append((dtype, opcode, present, valid_bytes, partials, result))

    def group(self, dtype, opcode, present, valid_bytes, operands):
        wide, row_present = reduce_group(dtype, opcode, present, operands)
        result = pack_beat(dtype, wide, row_present, valid_bytes)
        self.gr.append((dtype, opcode, present, valid_bytes, operands, result))


def garbage_beats(rng, count):
    return [bytearray(rng.getrandbits(8) for _ in range(BEAT_BYTES)) for _ in range(count)]


def fill_absent(rng, operands, present):
    # Absent children carry random bytes to show that they never reach the result
    filler = garbage_beats(rng, len(operands))
    return [operands[c] if present >> c & 1 else filler[c] for c in range(len(operands))]


def build_datapath(rng, writer, random_cases):
    for dtype in DTYPES:
        source = Source(rng, dtype)
        for opcode in OPCODES:
            for _ in range(random_cases):
                style = rng.choice(STYLES)
                present = random_mask(rng, CHILDREN)
                operands = fill_absent(rng, styled_operands(source, style, CHILDREN), present)
                writer.datapath(dtype, opcode, present, random_bytes(rng, dtype), operands)

            for child in range(CHILDREN):
                operands = fill_absent(rng, styled_operands(source, "specials", CHILDREN), 1 << child)
                writer.datapath(dtype, opcode, 1 << child, random_bytes(rng, dtype), operands)

            writer.datapath(dtype, opcode, 0, BEAT_BYTES, garbage_beats(rng, CHILDREN))

            for valid_bytes in (1, ELEM_BYTES[dtype], BEAT_BYTES - 1, BEAT_BYTES // 2 + 1):
                operands = styled_operands(source, "clustered", CHILDREN)
                writer.datapath(dtype, opcode, 0xFF, valid_bytes, operands)

            if dtype != DT_INT32:
                zero_cases = max(1, 256 // lanes_of(dtype))
                for index in range(zero_cases):
                    present = 0xFF if index % 2 == 0 else random_mask(rng, CHILDREN)
                    operands = fill_absent(rng, signed_zero_operands(source, index), present)
                    writer.datapath(dtype, opcode, present, BEAT_BYTES, operands)

                for first_child, second_child, present in TIE_PLACES:
                    operands = fill_absent(rng, tie_operands(source, first_child, second_child), present)
                    writer.datapath(dtype, opcode, present, BEAT_BYTES, operands)

                for present in (0xFF, 0x0F, 0xC0):
                    operands = fill_absent(rng, saturation_operands(source), present)
                    writer.datapath(dtype, opcode, present, random_bytes(rng, dtype), operands)

                for _ in range(6 if dtype in (DT_BF16, DT_E4M3, DT_E5M2) else 3):
                    present = random_mask(rng, CHILDREN)
                    operands = fill_absent(rng, styled_operands(source, "infnan", CHILDREN), present)
                    writer.datapath(dtype, opcode, present, random_bytes(rng, dtype), operands)
            else:
                for present in (0x03, 0xFF):
                    operands = fill_absent(rng, int_wrap_operands(source), present)
                    writer.datapath(dtype, opcode, present, BEAT_BYTES, operands)


def build_every_code(rng, writer):
    # Every encoding of each narrow type passes through one child, so the
    # unpack of each code and the pack of each representable value are seen.
    for dtype in (DT_BF16, DT_FP16, DT_E4M3, DT_E5M2):
        size = ELEM_BYTES[dtype]
        lanes = lanes_of(dtype)
        codes = 1 << (8 * size)
        for index, first in enumerate(range(0, codes, lanes)):
            child = index % CHILDREN
            beat = bytearray()
            for code in range(first, first + lanes):
                beat += code.to_bytes(size, "little")
            operands = fill_absent(rng, [beat] * CHILDREN, 1 << child)
            writer.datapath(dtype, OPCODES[index % len(OPCODES)], 1 << child, BEAT_BYTES, operands)


def build_range_edges(rng, writer):
    # Lanes that carry only FP16 and FP8 leave out the subnormal and overflow
    # logic of binary32, so their sums are driven to the ends of that range:
    # every child at the largest finite value, the largest beside the smallest
    # subnormal, and runs of the smallest subnormal alone.
    for dtype in (DT_FP16, DT_E4M3, DT_E5M2):
        source = Source(rng, dtype)
        mask = (1 << source.man_bits) - 1
        largest = source.encode(0, source.max_finite_exp(), mask if source.has_inf else mask - 1)
        sign = 1 << (source.width - 1)
        picks = (largest, largest - 1, 1, 2, mask, 0)
        for opcode in OPCODES:
            for style in range(4):
                present = 0xFF if style < 2 else random_mask(rng, CHILDREN)
                beats = [bytearray() for _ in range(CHILDREN)]
                for _ in range(lanes_of(dtype)):
                    common = rng.getrandbits(1) * sign
                    for c in range(CHILDREN):
                        if style == 0:
                            value = largest | common
                        elif style == 1:
                            value = (largest if c % 2 else 1) | rng.getrandbits(1) * sign
                        elif style == 2:
                            value = 1 | (common if rng.random() < 0.8 else common ^ sign)
                        else:
                            value = rng.choice(picks) | rng.getrandbits(1) * sign
                        beats[c] += element_bytes(dtype, value)
                operands = fill_absent(rng, beats, present)
                writer.datapath(dtype, opcode, present, BEAT_BYTES, operands)


def build_combiner(rng, writer, random_cases):
    for dtype in DTYPES:
        for opcode in OPCODES:
            for _ in range(random_cases):
                style = rng.choice(PARTIAL_STYLES)
                if style == "ties":
                    present = 1 << rng.randrange(PARTIALS)
                else:
                    present = random_mask(rng, PARTIALS)
                partials = [partial_lanes(rng, dtype, style) for _ in range(PARTIALS)]
                writer.combiner(dtype, opcode, present, random_bytes(rng, dtype), partials)

            for present in range(1 << PARTIALS):
                partials = [partial_lanes(rng, dtype, "specials") for _ in range(PARTIALS)]
                writer.combiner(dtype, opcode, present, random_bytes(rng, dtype), partials)


def build_groups(rng, writer, cases_per_combination):
    for dtype in DTYPES:
        source = Source(rng, dtype)
        for opcode in OPCODES:
            for index in range(cases_per_combination):
                if index % 3 == 2:
                    present = rng.getrandbits(GROUP_CHILDREN) & rng.getrandbits(GROUP_CHILDREN)
                else:
                    present = (1 << rng.randint(CHILDREN + 1, GROUP_CHILDREN)) - 1
                style = rng.choice(STYLES)
                operands = fill_absent(rng, styled_operands(source, style, GROUP_CHILDREN), present)
                writer.group(dtype, opcode, present, random_bytes(rng, dtype), operands)


# -----------------------------------------------------------------------------
# Output files
# -----------------------------------------------------------------------------
def beat_hex(beat):
    return bytes(reversed(beat)).hex()


def lanes_hex(lanes):
    return "".join(f"{x:08x}" for x in reversed(lanes))


def control_word(dtype, opcode, present, valid_bytes):
    return f"{valid_bytes:02x}{present & 0xFF:02x}{opcode:02x}{dtype:02x}"


def write_file(folder, name, lines):
    header = "// generated by dv/scripts/gen_datapath_vectors.py\n"
    (folder / name).write_text(header + "\n".join(lines) + "\n")


def write_all(folder, writer):
    if len(writer.dp) > MAX_DP_CASES or len(writer.cb) > MAX_CB_CASES or len(writer.gr) > MAX_GR_CASES:
        sys.exit("case count exceeds the testbench memories")

    write_file(folder, "dp_control.hex", [control_word(d, o, p, b) for d, o, p, b, *_ in writer.dp])
    write_file(folder, "dp_operand.hex", [beat_hex(beat) for case in writer.dp for beat in case[4]])
    write_file(folder, "dp_result.hex", [beat_hex(case[5]) for case in writer.dp])
    write_file(folder, "dp_wide.hex", [lanes_hex(case[6]) for case in writer.dp])
    write_file(folder, "dp_wide_present.hex", [f"{case[7]:032x}" for case in writer.dp])

    write_file(folder, "cb_control.hex", [control_word(d, o, p, b) for d, o, p, b, *_ in writer.cb])
    write_file(folder, "cb_partial.hex", [lanes_hex(lanes) for case in writer.cb for lanes in case[4]])
    write_file(folder, "cb_result.hex", [beat_hex(case[5]) for case in writer.cb])

    write_file(folder, "gr_control.hex", [control_word(d, o, 0, b) for d, o, p, b, *_ in writer.gr])
    write_file(folder, "gr_present.hex", [f"{case[2]:08x}" for case in writer.gr])
    write_file(folder, "gr_operand.hex", [beat_hex(beat) for case in writer.gr for beat in case[4]])
    write_file(folder, "gr_result.hex", [beat_hex(case[5]) for case in writer.gr])

    counts = (len(writer.dp), len(writer.cb), len(writer.gr))
    write_file(folder, "counts.hex", [f"{count:08x}" for count in counts])


def main():
    parser = argparse.ArgumentParser(description="Datapath and combiner vectors for $readmemh")
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-cases", type=int, default=70)
    parser.add_argument("--combiner-cases", type=int, default=40)
    parser.add_argument("--group-cases", type=int, default=12)
    parser.add_argument("--report", action="store_true", help="print the coverage counters")
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(args.seed)
    writer = Writer()
    build_datapath(rng, writer, args.random_cases)
    build_every_code(rng, writer)
    build_combiner(rng, writer, args.combiner_cases)
    build_groups(rng, writer, args.group_cases)

    # Added after the others from a stream of their own, so the earlier cases stay as they were
    build_range_edges(random.Random(args.seed + 1), writer)

    units = ("datapath", "combiner")
    required = REQUIRED_EVENTS + [(d, unit, o) for d in DTYPES for o in OPCODES for unit in units]
    missing = [event for event in required if EVENTS[event] == 0]
    if missing:
        sys.exit(f"vector set misses {missing}")
    if args.report:
        for key in sorted(EVENTS, key=str):
            print(f"  {DTYPE_NAMES[key[0]]:6} {' '.join(str(x) for x in key[1:]):24} {EVENTS[key]:8}")

    args.folder.mkdir(parents=True, exist_ok=True)
    write_all(args.folder, writer)
    print(f"{len(writer.dp)} datapath, {len(writer.cb)} combiner and {len(writer.gr)} group cases")


if __name__ == "__main__":
    main()
