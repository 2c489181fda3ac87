#!/usr/bin/env python3
"""Compare the floating-point model with Berkeley SoftFloat and ml_dtypes."""

import argparse
import ctypes
import sys
import time
from fractions import Fraction

try:
    import numpy as np
    import ml_dtypes
    import softfloatpy as sf
except ImportError as error:
    print(f"fp-model: cannot run without NumPy, ml_dtypes and softfloatpy ({error})")
    print("fp-model: 0 passed, 1 failed")
    sys.exit(2)

VFADD, VFSUB, VFMUL, VFMIN, VFMAX, VFMACC, VFDOT2, VFDOT4_E4M3, VFDOT4_E5M2, VFCVT = range(0x20, 0x2A)
VFREDSUM, VFREDMAX, VFREDMIN = 0x2C, 0x2D, 0x2E
F32_TO_BF16, BF16_TO_F32, F32_TO_E4M3, E4M3_TO_F32, F32_TO_E5M2, E5M2_TO_F32, F32_TO_I32, I32_TO_F32 = range(8)

F32_NAN = 0x7FC00000
BF16_NAN = 0x7FC0
SIGN = 0x80000000
MIN_NORMAL = 0x00800000
UNDERFLOW = int(sf.ExceptionFlag.UNDERFLOW)
INVALID = int(sf.ExceptionFlag.INVALID)
SHOWN = 5


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        words = np.ctypeslib.ndpointer(dtype=np.uint32, flags="C_CONTIGUOUS")
        flags = np.ctypeslib.ndpointer(dtype=np.uint8, flags="C_CONTIGUOUS")
        self.lib.fm_fp_batch.argtypes = [ctypes.c_uint, ctypes.c_uint, words, words, words, words,
                                         ctypes.c_size_t]
        self.lib.fm_fp_batch.restype = None
        self.lib.fm_fp_batch_pair.argtypes = [ctypes.c_uint, words, words, words, ctypes.c_size_t]
        self.lib.fm_fp_batch_pair.restype = None
        self.lib.fm_fp_reduce.argtypes = [ctypes.c_uint, words, flags, ctypes.c_uint, ctypes.c_uint,
                                          ctypes.c_uint32]
        self.lib.fm_fp_reduce.restype = ctypes.c_uint32

    @staticmethod
    def words(values, size=None):
        values = np.asarray(values, dtype=np.int64) & 0xFFFFFFFF
        if size is not None:
            values = np.broadcast_to(values, (size,))
        return np.ascontiguousarray(values, dtype=np.uint32)

    def element(self, funct6, vs2, op1=0, vd=0, cvt=0):
        vs2 = self.words(vs2)
        op1 = self.words(op1, vs2.size)
        vd = self.words(vd, vs2.size)
        result = np.zeros(vs2.size, dtype=np.uint32)
        self.lib.fm_fp_batch(funct6, cvt, vs2, op1, vd, result, vs2.size)
        return result

    def pair(self, which, a, b):
        a = self.words(a)
        b = self.words(b, a.size)
        result = np.zeros(a.size, dtype=np.uint32)
        self.lib.fm_fp_batch_pair(which, a, b, result, a.size)
        return result

    def reduce(self, funct6, elements, active, lanes, scalar):
        elements = self.words(elements)
        active = np.ascontiguousarray(active, dtype=np.uint8)
        return self.lib.fm_fp_reduce(funct6, elements, active, elements.size, lanes, scalar)


class Report:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.cases = 0

    def compare(self, name, inputs, got, expected, width=8):
        got = np.asarray(got, dtype=np.int64)
        expected = np.asarray(expected, dtype=np.int64)
        bad = np.nonzero(got != expected)[0]
        self.cases += got.size
        if bad.size == 0:
            print(f"pass  {name:<34} {got.size:>9} cases")
            self.passed += 1
            return
        print(f"FAIL  {name:<34} {bad.size} of {got.size} cases differ")
        for i in bad[:SHOWN]:
            operands = " ".join(f"0x{int(column[i]):08x}" for column in inputs)
            print(f"      {operands} -> model 0x{int(got[i]):0{width}x}, "
                  f"expected 0x{int(expected[i]):0{width}x}")
        self.failed += 1

    def expect(self, name, ok, detail):
        print(f"{'pass' if ok else 'FAIL'}  {name:<34} {detail}")
        if ok:
            self.passed += 1
        else:
            self.failed += 1


# FP32 reference through SoftFloat

def to_float32(word):
    return sf.Float32.from_bytes(int(word).to_bytes(4, "big"))


def from_float32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(word):
    return (word & 0x7F800000) == 0x7F800000 and (word & 0x7FFFFF) != 0


def flush(word):
    return word & SIGN if (word & 0x7F800000) == 0 else word


def finish(word, flags):
    """Result rules around SoftFloat (tininess after rounding)."""
    if is_nan(word):
        return F32_NAN
    if (word & 0x7F800000) == 0:
        return word & SIGN
    if (word & 0x7FFFFFFF) == MIN_NORMAL and flags & UNDERFLOW:
        return word & SIGN
    return word


def softfloat(function, *operands):
    sf.set_exception_flags(0)
    result = function(*[to_float32(flush(int(o))) for o in operands])
    return finish(from_float32(result), sf.get_exception_flags())


def ref_add(a, b):
    return softfloat(sf.f32_add, a, b)


def ref_sub(a, b):
    return softfloat(sf.f32_sub, a, b)


def ref_mul(a, b):
    return softfloat(sf.f32_mul, a, b)


def ref_fma(x, y, z):
    return softfloat(sf.f32_mul_add, x, y, z)


def ref_minmax(a, b, maximum):
    a, b = flush(int(a)), flush(int(b))
    if is_nan(a) and is_nan(b):
        return F32_NAN
    if is_nan(a):
        return b
    if is_nan(b):
        return a
    x, y = to_float32(a), to_float32(b)
    if sf.f32_eq(x, y):
        a_below = bool(a & SIGN) and not b & SIGN
    else:
        a_below = sf.f32_lt_quiet(x, y)
    return (b if a_below else a) if maximum else (a if a_below else b)


def ref_f32_to_i32(a):
    a = flush(int(a))
    if is_nan(a):
        return 0x7FFFFFFF
    sf.set_exception_flags(0)
    value = sf.f32_to_i32(to_float32(a), sf.RoundingMode.NEAR_EVEN, False).to_int()
    if sf.get_exception_flags() & INVALID:
        return 0x80000000 if a & SIGN else 0x7FFFFFFF
    return value & 0xFFFFFFFF


def ref_i32_to_f32(a):
    value = int(a) - (1 << 32) if a & SIGN else int(a)
    return from_float32(sf.i32_to_f32(sf.Int32.from_int(value)))


def ref_vfdot2(a, b, c):
    a, b = int(a), int(b)
    t = ref_fma((a & 0xFFFF) << 16, (b & 0xFFFF) << 16, c)
    return ref_fma(a & 0xFFFF0000, b & 0xFFFF0000, t)


# Exact rounding of a rational to FP32, for the FP8 dot products

def round_to_f32(value):
    if value == 0:
        raise ValueError("zero has no rounding")
    sign = SIGN if value < 0 else 0
    value = abs(value)
    n, d = value.numerator, value.denominator
    e = n.bit_length() - d.bit_length()
    if (n << max(-e, 0)) < (d << max(e, 0)):
        e -= 1
    shift = 23 - e
    top = n << shift if shift >= 0 else n
    bottom = d if shift >= 0 else d << -shift
    m, rest = divmod(top, bottom)
    if 2 * rest > bottom or (2 * rest == bottom and m & 1):
        m += 1
    if m == 1 << 24:
        m >>= 1
        e += 1
    if e < -126:
        return sign
    if e > 127:
        return sign | 0x7F800000
    return sign | ((e + 127) << 23) | (m - (1 << 23))


class Fp8:
    def __init__(self, dtype, lsb):
        codes = np.arange(256, dtype=np.uint8).view(dtype).astype(np.float64)
        self.nan = np.isnan(codes)
        self.inf = np.isinf(codes)
        self.negative = np.signbit(codes)
        self.value = [None if self.nan[c] or self.inf[c] else Fraction(float(codes[c]))
                      for c in range(256)]
        self.lsb = lsb


def float32_value(word):
    return Fraction(float(np.array([word], dtype=np.uint32).view(np.float32)[0]))


def ref_vfdot4(fmt, a, b, c):
    a, b, c = int(a), int(b), flush(int(c))
    nan = is_nan(c)
    positive_inf = c == 0x7F800000
    negative_inf = c == 0xFF800000
    every_zero_negative = bool(c & SIGN)
    total = Fraction(0)
    nonzero = (c & 0x7FFFFFFF) != 0
    if nonzero and not positive_inf and not negative_inf and not nan:
        total = float32_value(c)
    for k in range(4):
        x, y = (a >> (8 * k)) & 0xFF, (b >> (8 * k)) & 0xFF
        negative = bool(fmt.negative[x]) != bool(fmt.negative[y])
        if fmt.nan[x] or fmt.nan[y]:
            nan = True
            continue
        x_zero = not fmt.inf[x] and fmt.value[x] == 0
        y_zero = not fmt.inf[y] and fmt.value[y] == 0
        if fmt.inf[x] or fmt.inf[y]:
            if x_zero or y_zero:
                nan = True
            elif negative:
                negative_inf = True
            else:
                positive_inf = True
            continue
        product = fmt.value[x] * fmt.value[y]
        if product != 0:
            nonzero = True
            total += product
        if not negative:
            every_zero_negative = False
    if nan or (positive_inf and negative_inf):
        return F32_NAN
    if positive_inf:
        return 0x7F800000
    if negative_inf:
        return 0xFF800000
    if total == 0:
        return SIGN if every_zero_negative and not nonzero else 0
    return round_to_f32(total)


# Operand sets

def f32_words(exponent, fraction, sign):
    return (np.asarray(sign, dtype=np.int64) << 31) | (np.asarray(exponent, dtype=np.int64) << 23) \
        | np.asarray(fraction, dtype=np.int64)


def operand_mix(rng, count):
    """FP32 words of every class, near-1 values weighted so that sums cancel."""
    kind = rng.integers(0, 16, count)
    sign = rng.integers(0, 2, count)
    fraction = rng.integers(0, 1 << 23, count)
    exponent = rng.integers(1, 255, count)
    exponent = np.where(kind < 5, rng.integers(118, 138, count), exponent)
    exponent = np.where(kind == 5, rng.integers(1, 5, count), exponent)
    exponent = np.where(kind == 6, rng.integers(250, 255, count), exponent)
    words = f32_words(exponent, fraction, sign)
    special = np.array([0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000,
                        0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
                        0x7F800001, 0x7FFFFFFF, 0x3F800000, 0xBF800000], dtype=np.int64)
    words = np.where(kind == 7, special[rng.integers(0, special.size, count)], words)
    words = np.where(kind == 8, (sign << 31) | rng.integers(1, 1 << 23, count), words)
    nan = (sign << 31) | 0x7F800000 | rng.integers(1, 1 << 23, count)
    words = np.where(kind == 9, nan, words)
    words = np.where(kind == 10, (sign << 31) | 0x7F800000, words)
    words = np.where(kind == 11, sign << 31, words)
    return words


def add_pairs(rng, count):
    a = operand_mix(rng, count)
    b = operand_mix(rng, count)
    part = count // 6
    sign = rng.integers(0, 2, part)
    exponent = rng.integers(1, 255, part)
    base = f32_words(exponent, rng.integers(0, 1 << 23, part), sign)
    # alignment and sticky bits
    shift = rng.integers(-30, 31, part)
    near = f32_words(np.clip(exponent + shift, 0, 254), rng.integers(0, 1 << 23, part),
                     rng.integers(0, 2, part))
    # cancellation, a few units apart
    cancel = (base ^ SIGN) + rng.integers(-4, 5, part)
    # ties: half an ulp of a, or one and a half
    half = np.where(rng.integers(0, 2, part) == 1,
                    f32_words(np.clip(exponent - 24, 0, 254), 0, rng.integers(0, 2, part)),
                    f32_words(np.clip(exponent - 23, 0, 254), 1 << 22, rng.integers(0, 2, part)))
    # results near the smallest normal
    low = f32_words(rng.integers(1, 3, part), rng.integers(0, 1 << 23, part), sign)
    low_other = f32_words(rng.integers(1, 3, part), rng.integers(0, 1 << 23, part), 1 - sign)
    a = np.concatenate([a, base, base, base, low])
    b = np.concatenate([b, near, cancel & 0xFFFFFFFF, half, low_other])
    return a & 0xFFFFFFFF, b & 0xFFFFFFFF


def mul_pairs(rng, count):
    a = operand_mix(rng, count)
    b = operand_mix(rng, count)
    part = count // 4
    # products near 2^-126 and 2^128
    ea = rng.integers(1, 255, part)
    target = np.where(rng.integers(0, 2, part) == 1, rng.integers(125, 130, part),
                      rng.integers(253, 257, part))
    eb = np.clip(target - ea, 1, 254)
    near_a = f32_words(ea, rng.integers(0, 1 << 23, part), rng.integers(0, 2, part))
    near_b = f32_words(eb, rng.integers(0, 1 << 23, part), rng.integers(0, 2, part))
    # mantissas whose product sits next to a power of two
    ma = rng.integers(1 << 23, 1 << 24, part)
    mb = np.clip((1 << 47) // ma + rng.integers(-2, 3, part), 1 << 23, (1 << 24) - 1)
    ea2 = rng.integers(1, 127, part)
    eb2 = np.where(rng.integers(0, 4, part) == 0, rng.integers(1, 255, part), 127 - ea2)
    edge_a = f32_words(ea2, ma - (1 << 23), rng.integers(0, 2, part))
    edge_b = f32_words(eb2, mb - (1 << 23), rng.integers(0, 2, part))
    # ties: (1 + i 2^-12)(1 + j 2^-12) with i j odd
    i = rng.integers(0, 1 << 11, part) * 2 + 1
    j = rng.integers(0, 1 << 11, part) * 2 + 1
    ea3 = rng.integers(1, 255, part)
    eb3 = np.clip(np.where(rng.integers(0, 2, part) == 1, rng.integers(1, 255, part),
                           127 + 127 - 126 - ea3 + rng.integers(-1, 2, part)), 1, 254)
    tie_a = f32_words(ea3, i << 11, rng.integers(0, 2, part))
    tie_b = f32_words(eb3, j << 11, rng.integers(0, 2, part))
    a = np.concatenate([a, near_a, edge_a, tie_a])
    b = np.concatenate([b, near_b, edge_b, tie_b])
    return a & 0xFFFFFFFF, b & 0xFFFFFFFF


def fma_triples(rng, count):
    a, b = mul_pairs(rng, count)
    c = operand_mix(rng, a.size)
    part = a.size // 3
    # addends that cancel the product up to its rounding error
    products = np.array([ref_mul(x, y) for x, y in zip(a[:part], b[:part])], dtype=np.int64)
    finite = (products & 0x7F800000) != 0x7F800000
    c[:part] = np.where(finite, (products ^ SIGN) + rng.integers(-2, 3, part), c[:part])
    # addends near the product in magnitude
    shift = rng.integers(-30, 31, part)
    exponent = np.clip(((products >> 23) & 0xFF) + shift, 0, 254)
    c[part:2 * part] = f32_words(exponent, rng.integers(0, 1 << 23, part), rng.integers(0, 2, part))
    return a, b, c & 0xFFFFFFFF


def bf16_mix(rng, count):
    return operand_mix(rng, count) >> 16


def dot2_triples(rng, count):
    a = (bf16_mix(rng, count) << 16) | bf16_mix(rng, count)
    b = (bf16_mix(rng, count) << 16) | bf16_mix(rng, count)
    c = operand_mix(rng, count)
    part = count // 3
    # the high product cancels the low one
    a[:part] = ((a[:part] & 0xFFFF) << 16) | (a[:part] & 0xFFFF)
    b[:part] = (((b[:part] & 0xFFFF) ^ 0x8000) << 16) | (b[:part] & 0xFFFF)
    c[:part] = np.where(rng.integers(0, 2, part) == 1, c[:part], c[:part] & SIGN)
    return a & 0xFFFFFFFF, b & 0xFFFFFFFF, c & 0xFFFFFFFF


# Checks

def check_binary(model, report, rng):
    a, b = add_pairs(rng, 120000)
    report.compare("vfadd.vv", [a, b], model.element(VFADD, a, b),
                   [ref_add(x, y) for x, y in zip(a, b)])
    report.compare("vfsub.vv", [a, b], model.element(VFSUB, a, b),
                   [ref_sub(x, y) for x, y in zip(a, b)])
    a, b = mul_pairs(rng, 120000)
    report.compare("vfmul.vv", [a, b], model.element(VFMUL, a, b),
                   [ref_mul(x, y) for x, y in zip(a, b)])

    a = operand_mix(rng, 60000)
    b = np.where(rng.integers(0, 4, a.size) == 0, a ^ SIGN, operand_mix(rng, a.size)) & 0xFFFFFFFF
    report.compare("vfmin.vv", [a, b], model.element(VFMIN, a, b),
                   [ref_minmax(x, y, False) for x, y in zip(a, b)])
    report.compare("vfmax.vv", [a, b], model.element(VFMAX, a, b),
                   [ref_minmax(x, y, True) for x, y in zip(a, b)])

    # the reduction helpers of the API
    a, b = add_pairs(rng, 20000)
    report.compare("fm_fp_add", [a, b], model.pair(0, a, b), [ref_add(x, y) for x, y in zip(a, b)])
    report.compare("fm_fp_max", [a, b], model.pair(1, a, b),
                   [ref_minmax(x, y, True) for x, y in zip(a, b)])
    report.compare("fm_fp_min", [a, b], model.pair(2, a, b),
                   [ref_minmax(x, y, False) for x, y in zip(a, b)])


def check_fma(model, report, rng):
    a, b, c = fma_triples(rng, 120000)
    report.compare("vfmacc.vv", [a, b, c], model.element(VFMACC, a, b, c),
                   [ref_fma(y, x, z) for x, y, z in zip(a, b, c)])
    a, b, c = dot2_triples(rng, 60000)
    report.compare("vfdot2.vv", [a, b, c], model.element(VFDOT2, a, b, c),
                   [ref_vfdot2(x, y, z) for x, y, z in zip(a, b, c)])


def dot4_quadruples(rng, fmt, count):
    a = rng.integers(0, 1 << 32, count, dtype=np.int64)
    b = rng.integers(0, 1 << 32, count, dtype=np.int64)
    finite = np.array([c for c in range(256) if not fmt.nan[c] and not fmt.inf[c]], dtype=np.int64)
    part = count // 4
    # finite codes only
    pick = rng.choice(finite, size=(2 * part, 4))
    a[:part] = (pick[:part] << np.array([0, 8, 16, 24])).sum(axis=1)
    b[:part] = (pick[part:] << np.array([0, 8, 16, 24])).sum(axis=1)
    # pairs of products that cancel
    x = rng.choice(finite, size=(part, 2))
    y = rng.choice(finite, size=(part, 2))
    a[part:2 * part] = x[:, 0] | (x[:, 0] << 8) | (x[:, 1] << 16) | (x[:, 1] << 24)
    b[part:2 * part] = y[:, 0] | ((y[:, 0] ^ 0x80) << 8) | (y[:, 1] << 16) | ((y[:, 1] ^ 0x80) << 24)
    # zeros of both signs only
    zero = np.array([0x00, 0x80], dtype=np.int64)
    z = rng.choice(zero, size=(2 * part, 4))
    a[2 * part:3 * part] = (z[:part] << np.array([0, 8, 16, 24])).sum(axis=1)
    b[2 * part:3 * part] = (z[part:] << np.array([0, 8, 16, 24])).sum(axis=1)

    c = operand_mix(rng, count)
    # addends in the range of the products, and addends that cancel the sum
    scale = 127 + rng.integers(-40 if fmt.lsb == -32 else -22, 36 if fmt.lsb == -32 else 20, count)
    mixed = f32_words(scale, rng.integers(0, 1 << 23, count), rng.integers(0, 2, count))
    c = np.where(rng.integers(0, 2, count) == 1, mixed, c)
    c[2 * part:3 * part] = rng.choice(np.array([0, SIGN], dtype=np.int64), size=part)
    for i in range(3 * part, 3 * part + part // 2):
        exact = ref_vfdot4(fmt, a[i], b[i], 0)
        if not is_nan(exact) and (exact & 0x7F800000) != 0x7F800000:
            c[i] = exact ^ SIGN
    return a & 0xFFFFFFFF, b & 0xFFFFFFFF, c & 0xFFFFFFFF


def check_dot4(model, report, rng):
    for name, funct6, dtype, lsb in (("e4m3", VFDOT4_E4M3, ml_dtypes.float8_e4m3fn, -18),
                                     ("e5m2", VFDOT4_E5M2, ml_dtypes.float8_e5m2, -32)):
        fmt = Fp8(dtype, lsb)
        # every product pair in each byte, beside -0 products and a -0 vd
        x, y = np.meshgrid(np.arange(256), np.arange(256), indexing="ij")
        x, y = x.ravel(), y.ravel()
        lane = np.arange(x.size) % 4
        other = 0x80808080 & ~(0xFF << (8 * lane))
        a = (x << (8 * lane)) | other
        b = y << (8 * lane)
        c = np.full(a.size, SIGN)
        report.compare(f"vfdot4.{name} product pairs", [a, b, c], model.element(funct6, a, b, c),
                       [ref_vfdot4(fmt, p, q, r) for p, q, r in zip(a, b, c)])

        a, b, c = dot4_quadruples(rng, fmt, 100000)
        report.compare(f"vfdot4.{name} quadruples", [a, b, c], model.element(funct6, a, b, c),
                       [ref_vfdot4(fmt, p, q, r) for p, q, r in zip(a, b, c)])


def flush_array(words):
    words = np.asarray(words, dtype=np.int64)
    return np.where((words & 0x7F800000) == 0, words & SIGN, words)


def as_float32(words):
    return np.ascontiguousarray(np.asarray(words, dtype=np.int64) & 0xFFFFFFFF,
                                dtype=np.uint32).view(np.float32)


def ref_to_bf16(words):
    words = flush_array(words)
    with np.errstate(all="ignore"):
        result = as_float32(words).astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.int64)
    sign = result & 0x8000
    nan = ((words & 0x7F800000) == 0x7F800000) & ((words & 0x7FFFFF) != 0)
    result = np.where(nan, BF16_NAN, result)
    result = np.where((result & 0x7F80) == 0, sign, result)
    # Tininess after rounding: below the midpoint between 2^-126 and the
    # largest 8-bit value under it, the unbounded rounding is under 2^-126.
    magnitude = words & 0x7FFFFFFF
    tiny = ((result & 0x7FFF) == 0x0080) & (magnitude < 0x007F8000)
    return np.where(tiny, sign, result)


def ref_to_fp8(words, dtype, largest, nan_code):
    words = flush_array(words)
    with np.errstate(all="ignore"):
        converted = as_float32(words).astype(dtype)
    result = converted.view(np.uint8).astype(np.int64)
    wide = converted.astype(np.float32)
    source_nan = ((words & 0x7F800000) == 0x7F800000) & ((words & 0x7FFFFF) != 0)
    out_of_range = np.isnan(wide) | np.isinf(wide)
    result = np.where(out_of_range, ((words >> 24) & 0x80) | largest, result)
    return np.where(source_nan, nan_code, result)


def ref_from_narrow(codes, dtype, bits):
    narrow = np.ascontiguousarray(np.asarray(codes, dtype=np.int64) & ((1 << bits) - 1),
                                  dtype=np.uint8 if bits == 8 else np.uint16).view(dtype)
    with np.errstate(all="ignore"):
        words = narrow.astype(np.float32).view(np.uint32).astype(np.int64)
    nan = ((words & 0x7F800000) == 0x7F800000) & ((words & 0x7FFFFF) != 0)
    return np.where(nan, F32_NAN, flush_array(words))


def fp8_inputs(dtype):
    codes = np.arange(256, dtype=np.uint8).view(dtype).astype(np.float64)
    finite = np.unique(np.abs(codes[np.isfinite(codes)]))
    largest = finite.max()
    beyond = np.array([largest * 1.0625, largest * 1.125, largest * 1.25, largest * 2, largest * 1e6])
    values = np.concatenate([finite, beyond])
    middle = (values[1:] + values[:-1]) / 2
    points = np.concatenate([values, middle]).astype(np.float32).view(np.uint32).astype(np.int64)
    around = np.concatenate([points, points + 1, points - 1])
    around = around[(around >= 0) & (around < 0x7F800000)]
    return np.concatenate([around, around | SIGN])


def check_convert(model, report, rng):
    dense = np.concatenate([operand_mix(rng, 400000),
                            rng.integers(0, 1 << 32, 400000, dtype=np.int64)])
    upper = rng.integers(0, 1 << 32, 1 << 16, dtype=np.int64)

    # BF16
    codes = np.arange(1 << 16, dtype=np.int64)
    got = model.element(VFCVT, codes | (upper & 0xFFFF0000), cvt=BF16_TO_F32)
    report.compare("vfcvt bf16->f32 every code", [codes], got, ref_from_narrow(codes, ml_dtypes.bfloat16, 16))
    words = np.concatenate([codes << 16, (codes << 16) | 0x8000, (codes << 16) | 0x7FFF,
                            (codes << 16) | 0x8001, (codes << 16) | (upper & 0xFFFF), dense])
    report.compare("vfcvt f32->bf16", [words], model.element(VFCVT, words, cvt=F32_TO_BF16),
                   ref_to_bf16(words))

    # FP8
    for name, to_code, from_code, dtype, largest, nan_code in (
            ("e4m3", F32_TO_E4M3, E4M3_TO_F32, ml_dtypes.float8_e4m3fn, 0x7E, 0x7F),
            ("e5m2", F32_TO_E5M2, E5M2_TO_F32, ml_dtypes.float8_e5m2, 0x7B, 0x7E)):
        codes = np.arange(256, dtype=np.int64)
        got = model.element(VFCVT, codes | (upper[:256] & 0xFFFFFF00), cvt=from_code)
        report.compare(f"vfcvt {name}->f32 every code", [codes], got,
                       ref_from_narrow(codes, dtype, 8))
        words = np.concatenate([fp8_inputs(dtype), dense])
        report.compare(f"vfcvt f32->{name}", [words], model.element(VFCVT, words, cvt=to_code),
                       ref_to_fp8(words, dtype, largest, nan_code))

    # int32
    part = 30000
    halves = f32_words(rng.integers(127, 158, part), rng.integers(0, 1 << 23, part),
                       rng.integers(0, 2, part))
    ties = np.array([to_float32_word(k + 0.5) for k in rng.integers(-(1 << 22), 1 << 22, part)])
    edges = np.array([0x4EFFFFFF, 0x4F000000, 0x4F000001, 0xCF000000, 0xCF000001, 0xCEFFFFFF,
                      0x3F000000, 0xBF000000, 0x3FC00000, 0xBFC00000, 0x40200000, 0x3EFFFFFF,
                      0x7F800000, 0xFF800000, 0x7FC00000, 0xFF800001, 0x00000001, 0x80000001],
                     dtype=np.int64)
    words = np.concatenate([operand_mix(rng, 60000), halves, ties, edges]) & 0xFFFFFFFF
    report.compare("vfcvt f32->i32", [words], model.element(VFCVT, words, cvt=F32_TO_I32),
                   [ref_f32_to_i32(w) for w in words])
    value = rng.integers(1 << 24, 1 << 31, part, dtype=np.int64)
    tied = (value | 1) << rng.integers(0, 7, part) & 0x7FFFFFFF
    integers = np.concatenate([rng.integers(0, 1 << 32, 60000, dtype=np.int64), tied, tied ^ 0xFFFFFFFF,
                               np.array([0, 1, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFF,
                                         0x01000001, 0x01000003, 0xFEFFFFFF])])
    report.compare("vfcvt i32->f32", [integers], model.element(VFCVT, integers, cvt=I32_TO_F32),
                   [ref_i32_to_f32(w) for w in integers])

    # an unused conversion code leaves nothing behind
    report.compare("vfcvt unused code", [words[:16]], model.element(VFCVT, words[:16], cvt=8),
                   np.zeros(16, dtype=np.int64))


def to_float32_word(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def ref_reduce_sum(elements, active, lanes, scalar):
    partial = [SIGN] * (4 * lanes)
    for i, (word, on) in enumerate(zip(elements, active)):
        if on:
            slot = 4 * (i % lanes) + (i // lanes) % 4
            partial[slot] = ref_add(partial[slot], word)
    while len(partial) > 1:
        partial = [ref_add(partial[2 * p], partial[2 * p + 1]) for p in range(len(partial) // 2)]
    return ref_add(partial[0], scalar)


def ref_reduce_minmax(elements, active, scalar, maximum):
    result = ref_minmax(F32_NAN, scalar, maximum)
    for word, on in zip(elements, active):
        if on:
            result = ref_minmax(result, word, maximum)
    return result


def check_reduce(model, report, rng):
    for lanes, vlen in ((4, 256), (2, 128)):
        cases, got, expected = [], {}, {}
        for funct6 in (VFREDSUM, VFREDMAX, VFREDMIN):
            got[funct6], expected[funct6] = [], []
        for trial in range(400):
            count = int(rng.integers(1, vlen // 32 * 8 + 1))
            style = trial % 4
            if style == 0:
                elements = operand_mix(rng, count)
            elif style == 1:
                base = f32_words(rng.integers(120, 135, count), rng.integers(0, 1 << 23, count),
                                 rng.integers(0, 2, count))
                elements = np.where(rng.integers(0, 2, count) == 1, base, base ^ SIGN)
            elif style == 2:
                elements = f32_words(rng.integers(100, 160, count), rng.integers(0, 1 << 23, count),
                                     rng.integers(0, 2, count))
            else:
                elements = rng.choice(np.array([0, SIGN, 1, SIGN | 1], dtype=np.int64), count)
            elements = elements & 0xFFFFFFFF
            active = (rng.integers(0, 4, count) != 0).astype(np.uint8) if trial % 3 else \
                np.ones(count, dtype=np.uint8)
            scalar = int(operand_mix(rng, 1)[0] & 0xFFFFFFFF) if trial % 5 else \
                int(rng.choice([0, SIGN]))
            cases.append((count, scalar))
            for funct6 in (VFREDSUM, VFREDMAX, VFREDMIN):
                got[funct6].append(model.reduce(funct6, elements, active, lanes, scalar))
            expected[VFREDSUM].append(ref_reduce_sum(elements, active, lanes, scalar))
            expected[VFREDMAX].append(ref_reduce_minmax(elements, active, scalar, True))
            expected[VFREDMIN].append(ref_reduce_minmax(elements, active, scalar, False))
        inputs = [np.array([c for c, _ in cases]), np.array([s for _, s in cases])]
        for funct6, name in ((VFREDSUM, "vfredsum"), (VFREDMAX, "vfredmax"), (VFREDMIN, "vfredmin")):
            report.compare(f"{name}.vs {lanes} lanes", inputs, got[funct6], expected[funct6])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", required=True, help="shared library of the floating-point model")
    args = parser.parse_args()

    report = Report()
    start = time.time()
    try:
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
        sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
        model = Model(args.lib)
        for seed, step in enumerate((check_binary, check_fma, check_dot4, check_convert,
                                     check_reduce), 1):
            step(model, report, np.random.default_rng(seed))
    except Exception as error:
        print(f"FAIL  could not complete the check: {error!r}")
        report.failed += 1

    print(f"fp-model: {report.cases} cases in {time.time() - start:.0f} s")
    print(f"fp-model: {report.passed} passed, {report.failed} failed")
    return 0 if report.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
