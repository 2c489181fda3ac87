#!/usr/bin/env python3
"""Compare the NLU model with float64 NumPy and SciPy."""

import argparse
import ctypes
import sys

try:
    import numpy as np
    from scipy.special import erf
except ImportError as error:
    print(f"nlu-accuracy: cannot run without NumPy and SciPy ({error})")
    print("nlu-accuracy: 0 passed, 1 failed")
    sys.exit(2)

VEXP, VRECMUL, VRSQRT, VRSQRTMUL, VGELU = 0x10, 0x11, 0x12, 0x13, 0x14
VFEXP, VFRECMUL, VFRSQRT, VFRSQRTMUL, VFGELU = 0x30, 0x31, 0x32, 0x33, 0x34
VFREDSUM, VFREDMAX = 0x2C, 0x2D
ROW = 256
# A floating-point softmax row is reduced in strips of VLMAX at LMUL 8 (64
# elements on four lanes, 32 on two), each strip taking the running sum as vs1[0]
BUILD_LANES = (4, 2)

BOUND_GELU = 0.03
BOUND_SOFTMAX = 2.0 ** -7
BOUND_RSQRT = 2.0 ** -7
# Shares of the softmax budget, so that a failure points at one instruction
BOUND_EXP = 2.0 ** -10
BOUND_RECMUL = 2.0 ** -10


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        pointer = np.ctypeslib.ndpointer(dtype=np.uint32, flags="C_CONTIGUOUS")
        self.lib.fm_nlu_batch.argtypes = [ctypes.c_uint, pointer, pointer, pointer,
                                          ctypes.c_size_t]
        self.lib.fm_nlu_batch.restype = None
        flags = np.ctypeslib.ndpointer(dtype=np.uint8, flags="C_CONTIGUOUS")
        self.lib.fm_fp_reduce.argtypes = [ctypes.c_uint, pointer, flags, ctypes.c_uint,
                                          ctypes.c_uint, ctypes.c_uint32]
        self.lib.fm_fp_reduce.restype = ctypes.c_uint32

    def run(self, funct6, operand, scalar):
        operand = np.ascontiguousarray(np.asarray(operand, dtype=np.int64) & 0xFFFFFFFF,
                                       dtype=np.uint32)
        scalar = np.ascontiguousarray(
            np.broadcast_to(np.asarray(scalar, dtype=np.int64) & 0xFFFFFFFF, operand.shape),
            dtype=np.uint32)
        result = np.zeros(operand.shape, dtype=np.uint32)
        self.lib.fm_nlu_batch(funct6, operand, scalar, result, operand.size)
        return result

    def reduce(self, funct6, elements, lanes, scalar):
        elements = np.ascontiguousarray(elements, dtype=np.uint32)
        active = np.ones(elements.size, dtype=np.uint8)
        return self.lib.fm_fp_reduce(funct6, elements, active, elements.size, lanes, scalar)


def signed16(values):
    values = np.asarray(values, dtype=np.int64) & 0xFFFF
    return np.where(values >= 0x8000, values - 0x10000, values)


class Report:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.rows = []

    def check(self, name, measure, worst, bound, where, ok=None):
        if ok is None:
            ok = worst <= bound
        status = "pass" if ok else "FAIL"
        print(f"{status}  {name:<26} {measure:<34} worst {worst:.3e} "
              f"(2^{np.log2(worst) if worst > 0 else float('-inf'):.2f}) "
              f"bound {bound:.3e}  at {where}")
        self.rows.append((name, measure, bound, worst, where))
        if ok:
            self.passed += 1
        else:
            self.failed += 1

    def expect(self, name, ok, detail):
        print(f"{'pass' if ok else 'FAIL'}  {name:<26} {detail}")
        if ok:
            self.passed += 1
        else:
            self.failed += 1


def gelu_reference(x):
    return 0.5 * x * (1.0 + erf(x / np.sqrt(2.0)))


def check_gelu(model, report):
    codes = np.arange(-32768, 32768, dtype=np.int64)
    out = signed16(model.run(VGELU, codes, 0)) / 4096.0
    error = np.abs(out - gelu_reference(codes / 4096.0))
    worst = int(np.argmax(error))
    report.check("vgelu.v", "absolute, all inputs", error[worst], BOUND_GELU,
                 f"x = {codes[worst] / 4096.0:.6f}")

    edges = np.array([-12288, -8602, -3072, 0, 2048, 12288, -32768, 32767])
    around = np.concatenate([edges - 1, edges, edges + 1])
    around = around[(around >= -32768) & (around <= 32767)]
    out = signed16(model.run(VGELU, around, 0)) / 4096.0
    error = np.abs(out - gelu_reference(around / 4096.0))
    worst = int(np.argmax(error))
    report.check("vgelu.v breakpoints", "absolute, breakpoints and ends", error[worst],
                 BOUND_GELU, f"x = {around[worst] / 4096.0:.6f}")
    top = signed16(model.run(VGELU, [32767], 0))[0]
    report.expect("vgelu.v saturation", top == 32767, f"gelu(0x7fff) = {top}")


def exp_reference(diff):
    return np.minimum(np.exp(diff / 256.0), 65535.0 / 32768.0)


def check_exp(model, report):
    diff = np.arange(-32768, 32768, dtype=np.int64)
    out = model.run(VEXP, diff, 0) / 32768.0
    error = np.abs(out - exp_reference(diff))
    worst = int(np.argmax(error))
    report.check("vexp.vx", "absolute, every difference", error[worst], BOUND_EXP,
                 f"d = {diff[worst] / 256.0:.6f}")

    rng = np.random.default_rng(1)
    x = rng.integers(-32768, 32768, 1 << 20)
    peak = rng.integers(-32768, 32768, 1 << 20)
    extremes = np.array([-32768, -32767, -1, 0, 1, 32766, 32767])
    x = np.concatenate([x, np.repeat(extremes, extremes.size)])
    peak = np.concatenate([peak, np.tile(extremes, extremes.size)])
    out = model.run(VEXP, x, peak) / 32768.0
    error = np.abs(out - exp_reference(x - peak))
    worst = int(np.argmax(error))
    report.check("vexp.vx pairs", "absolute, x and max with saturation", error[worst],
                 BOUND_EXP, f"x = {x[worst] / 256.0:.4f}, max = {peak[worst] / 256.0:.4f}")
    zero = model.run(VEXP, [0], [0])[0]
    report.expect("vexp.vx zero", zero == 0x8000, f"exp(0) = 0x{zero:04x}")


def scalar_set(rng, count):
    powers = np.array([1 << i for i in range(32)], dtype=np.int64)
    near = np.concatenate([powers - 1, powers, powers + 1, powers + powers // 2])
    fixed = np.array([1, 2, 3, 5, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xC0000000,
                      0xFFFFFFFE, 0xFFFFFFFF], dtype=np.int64)
    spread = np.floor(2.0 ** rng.uniform(0.0, 32.0, count)).astype(np.int64)
    top = rng.integers(1 << 31, 1 << 32, count // 4, dtype=np.int64)
    values = np.concatenate([near, fixed, spread, top])
    return np.unique(values[(values > 0) & (values < (1 << 32))])


def check_recmul(model, report):
    rng = np.random.default_rng(2)
    v = np.arange(0, 65536, dtype=np.int64)
    worst = (0.0, 0, 0)
    for s in scalar_set(rng, 256):
        out = model.run(VRECMUL, v, s).astype(np.float64)
        exact = np.minimum(v * 32768.0 / float(s), 65535.0)
        excess = (np.abs(out - exact) - 0.5) / np.maximum(exact, 1.0)
        i = int(np.argmax(excess))
        if excess[i] > worst[0]:
            worst = (excess[i], int(v[i]), int(s))
    report.check("vrecmul.vx", "relative, beyond half an LSB", max(worst[0], 0.0),
                 BOUND_RECMUL, f"v = 0x{worst[1]:04x}, sum = 0x{worst[2]:08x}")
    out = model.run(VRECMUL, [0, 1, 0xFFFF], 0)
    report.expect("vrecmul.vx zero sum", bool(np.all(out == 0xFFFF)),
                  f"v / 0 = {[hex(o) for o in out]}")


def rsqrt_inputs(rng):
    powers = np.array([1 << i for i in range(32)], dtype=np.int64)
    near = np.concatenate([powers + d for d in range(-3, 4)])
    dense = np.arange(1, 1 << 20, dtype=np.int64)
    spread = np.floor(2.0 ** rng.uniform(0.0, 32.0, 1 << 22)).astype(np.int64)
    top = rng.integers(1 << 31, 1 << 32, 1 << 20, dtype=np.int64)
    fixed = np.array([0xFFFFFFFF, 0xFFFFFFFE, 0x80000000, 0x80000001], dtype=np.int64)
    values = np.concatenate([near, dense, spread, top, fixed])
    return np.unique(values[(values > 0) & (values < (1 << 32))])


def check_rsqrt(model, report):
    v = rsqrt_inputs(np.random.default_rng(3))
    out = model.run(VRSQRT, v, 0).astype(np.float64)
    exact = 2.0 ** 32 / np.sqrt(v.astype(np.float64))
    error = np.abs(out - exact) / exact
    worst = int(np.argmax(error))
    report.check("vrsqrt.v", f"relative, {v.size} inputs", error[worst], BOUND_RSQRT,
                 f"v = 0x{v[worst]:08x}")
    zero = model.run(VRSQRT, [0], 0)[0]
    report.expect("vrsqrt.v zero", zero == 0xFFFFFFFF, f"rsqrt(0) = 0x{zero:08x}")


def check_rsqrtmul(model, report):
    rng = np.random.default_rng(4)
    x = np.arange(-32768, 32768, dtype=np.int64)
    worst = (0.0, 0, 0)
    for var in scalar_set(rng, 192):
        out = signed16(model.run(VRSQRTMUL, x, var)).astype(np.float64)
        exact = np.clip(x * 4.0 * 256.0 / np.sqrt(float(var)), -32768.0, 32767.0)
        excess = (np.abs(out - exact) - 0.5) / np.maximum(np.abs(exact), 1.0)
        i = int(np.argmax(excess))
        if excess[i] > worst[0]:
            worst = (excess[i], int(x[i]), int(var))
    report.check("vrsqrtmul.vx", "relative, beyond half an LSB", max(worst[0], 0.0),
                 BOUND_RSQRT, f"x = {worst[1] / 256.0:.4f}, var = 0x{worst[2]:08x}")
    out = signed16(model.run(VRSQRTMUL, [1, 0, -1, 32767, -32768], 0))
    report.expect("vrsqrtmul.vx zero var", [int(o) for o in out] == [32767, 0, -32768, 32767, -32768],
                  f"x / sqrt(0) = {[int(o) for o in out]}")


def softmax_rows():
    rng = np.random.default_rng(5)
    rows = []
    for scale in (0.25, 1.0, 2.0, 4.0, 8.0, 16.0):
        for _ in range(40):
            rows.append(("random", rng.normal(rng.uniform(-60, 60), scale, ROW)))
    for value in (0.0, 1.0, -128.0, 127.99609375, 5.5):
        rows.append(("all equal", np.full(ROW, value)))
    for _ in range(100):
        top = rng.uniform(-100.0, 100.0)
        row = top - rng.uniform(5.0, 7.0, ROW)
        row[rng.integers(ROW)] = top
        rows.append(("one dominant", row))
    row = np.full(ROW, -6.25)
    row[17] = 0.0
    rows.append(("one dominant", row))
    for _ in range(20):
        rows.append(("wide spread", rng.uniform(-128.0, 127.99, ROW)))
        row = rng.uniform(-128.0, -100.0, ROW)
        row[rng.integers(ROW, size=4)] = 127.0
        rows.append(("wide spread", row))
    result = []
    for kind, row in rows:
        codes = np.clip(np.round(row * 256.0), -32768, 32767).astype(np.int64)
        result.append((kind, codes))
    return result


def check_softmax(model, report):
    worst = {}
    for kind, codes in softmax_rows():
        peak = int(codes.max())
        e = model.run(VEXP, codes, peak).astype(np.int64)
        total = int(e.sum())
        if total >= (1 << 32):
            raise RuntimeError(f"softmax sum 0x{total:x} does not fit in 32 bits")
        p = model.run(VRECMUL, e, total) / 32768.0
        x = codes / 256.0
        exact = np.exp(x - x.max())
        exact /= exact.sum()
        error = np.abs(p - exact)
        i = int(np.argmax(error))
        if error[i] >= worst.get(kind, (-1.0,))[0]:
            worst[kind] = (error[i], p[i], exact[i])
    for kind in ("random", "all equal", "one dominant", "wide spread"):
        error, got, exact = worst[kind]
        report.check(f"softmax {kind}", "absolute per probability", error, BOUND_SOFTMAX,
                     f"p = {got:.6f}, exact {exact:.6f}")


# Floating-point instructions, BF16 results

def to_words(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32).astype(np.int64)


def to_values(words):
    single = (np.asarray(words, dtype=np.int64) & 0xFFFFFFFF).astype(np.uint32).view(np.float32)
    with np.errstate(invalid="ignore"):
        return single.astype(np.float64)


def bf16_inputs(low, high):
    """FP32 words of every BF16 code whose value lies in [low, high]."""
    words = np.arange(1 << 16, dtype=np.int64) << 16
    values = to_values(words)
    keep = np.isfinite(values) & (values >= low) & (values <= high)
    return words[keep]


def dense_inputs(rng, low, high, count):
    uniform = rng.uniform(low, high, count)
    magnitude = 2.0 ** rng.uniform(-30.0, np.log2(max(abs(low), abs(high))), count)
    signed = np.where(rng.integers(0, 2, count) == 1, magnitude, -magnitude)
    words = to_words(np.concatenate([uniform, np.clip(signed, low, high)]))
    zeros = np.array([0x00000000, 0x80000000, 0x00000001, 0x807FFFFF], dtype=np.int64)
    return np.unique(np.concatenate([words, zeros]))


def expect_bf16(report, name, results):
    low = np.asarray(results, dtype=np.int64) & 0xFFFF
    report.expect(f"{name} format", bool(np.all(low == 0)),
                  f"{np.count_nonzero(low)} results with nonzero low half")


def check_fp_gelu(model, report):
    rng = np.random.default_rng(11)
    for label, words in (("every BF16 code", bf16_inputs(-8.0, 8.0)),
                         ("dense FP32", dense_inputs(rng, -8.0, 8.0, 1 << 20))):
        out = model.run(VFGELU, words, 0)
        x = to_values(words)
        error = np.abs(to_values(out) - gelu_reference(x))
        worst = int(np.argmax(error))
        report.check(f"vfgelu.v {label}", f"absolute, {words.size} inputs in [-8, 8]", error[worst],
                     BOUND_GELU, f"x = {x[worst]:.6f} (0x{words[worst]:08x})")
        expect_bf16(report, f"vfgelu.v {label}", out)


def check_fp_rsqrt(model, report):
    rng = np.random.default_rng(12)
    normal = np.arange(0x0080, 0x7F80, dtype=np.int64) << 16
    dense = np.unique(rng.integers(0x00800000, 0x7F800000, 1 << 21, dtype=np.int64))
    for label, words in (("every BF16 code", normal), ("dense FP32", dense)):
        out = model.run(VFRSQRT, words, 0)
        v = to_values(words)
        exact = 1.0 / np.sqrt(v)
        error = np.abs(to_values(out) - exact) / exact
        worst = int(np.argmax(error))
        report.check(f"vfrsqrt.v {label}", f"relative, {words.size} positive normals",
                     error[worst], BOUND_RSQRT, f"v = {v[worst]:.6e} (0x{words[worst]:08x})")
        expect_bf16(report, f"vfrsqrt.v {label}", out)

    # x / sqrt(var) with var over the BF16 codes of LayerNorm's range and x dense
    var = bf16_inputs(2.0 ** -40, 2.0 ** 40)
    var = var[to_values(var) > 0]
    x = to_words(rng.uniform(-64.0, 64.0, var.size))
    out = model.run(VFRSQRTMUL, x, var)
    exact = to_values(x) / np.sqrt(to_values(var))
    error = np.abs(to_values(out) - exact) / np.abs(exact)
    worst = int(np.argmax(error))
    report.check("vfrsqrtmul.vx", f"relative, {var.size} variances", error[worst], BOUND_RSQRT,
                 f"x = 0x{x[worst]:08x}, var = 0x{var[worst]:08x}")


def fp_softmax_rows():
    rng = np.random.default_rng(13)
    rows = []
    for scale in (0.25, 1.0, 2.0, 4.0, 8.0, 16.0, 64.0):
        for _ in range(30):
            rows.append(("random", rng.normal(rng.uniform(-1000, 1000), scale, ROW)))
    for _ in range(30):
        rows.append(("random", bf16_round(rng.normal(0.0, 3.0, ROW))))
    for value in (0.0, 1.0, -128.0, 127.99609375, 5.5, 1000.5, -3.0e30, 1.0e-30):
        rows.append(("all equal", np.full(ROW, value)))
    for _ in range(60):
        top = rng.uniform(-1000.0, 1000.0)
        row = top - rng.uniform(5.0, 7.0, ROW)
        row[rng.integers(ROW)] = top
        rows.append(("one dominant", row))
    for gap in (6.25, 5.0, 4.0, 100.0):
        row = np.full(ROW, -gap)
        row[17] = 0.0
        rows.append(("one dominant", row))
    return [(kind, to_words(row)) for kind, row in rows]


def bf16_round(values):
    words = to_words(values)
    words = (words + 0x7FFF + ((words >> 16) & 1)) & 0xFFFF0000
    return to_values(words)


def fp_softmax(model, words, lanes):
    strip = lanes * 2 * 8
    peak = 0x7FC00000
    for start in range(0, words.size, strip):
        peak = model.reduce(VFREDMAX, words[start:start + strip], lanes, peak)
    e = model.run(VFEXP, words, peak)
    total = 0
    for start in range(0, words.size, strip):
        total = model.reduce(VFREDSUM, e[start:start + strip], lanes, total)
    return model.run(VFRECMUL, e, total)


def check_fp_softmax(model, report):
    worst = {}
    for kind, words in fp_softmax_rows():
        x = to_values(words)
        exact = np.exp(x - x.max())
        exact /= exact.sum()
        for lanes in BUILD_LANES:
            p = to_values(fp_softmax(model, words, lanes))
            error = np.abs(p - exact)
            i = int(np.argmax(error))
            if error[i] >= worst.get(kind, (-1.0,))[0]:
                worst[kind] = (error[i], p[i], exact[i], lanes)
    for kind in ("random", "all equal", "one dominant"):
        error, got, exact, lanes = worst[kind]
        report.check(f"softmax BF16 {kind}", "absolute per probability", error, BOUND_SOFTMAX,
                     f"p = {got:.6f}, exact {exact:.6f}, {lanes} lanes")


# Special results of the floating-point NLU instructions, as the specification lists them
FP_SPECIAL_CASES = [
    (VFEXP, 0x7FC00001, 0x3F800000, 0x7FC00000), (VFEXP, 0x3F800000, 0xFF800001, 0x7FC00000),
    (VFEXP, 0x7F800000, 0x7F800000, 0x7FC00000), (VFEXP, 0xFF800000, 0xFF800000, 0x7FC00000),
    (VFEXP, 0x7F800000, 0x3F800000, 0x7F800000), (VFEXP, 0x3F800000, 0xFF800000, 0x7F800000),
    (VFEXP, 0xFF800000, 0x3F800000, 0x00000000), (VFEXP, 0x3F800000, 0x7F800000, 0x00000000),
    (VFEXP, 0x40600000, 0x40600000, 0x3F800000), (VFEXP, 0xBF800000, 0x00000000, 0x3EBC0000),
    (VFRECMUL, 0x00000000, 0x80000000, 0x7FC00000), (VFRECMUL, 0xFF800000, 0x7F800000, 0x7FC00000),
    (VFRECMUL, 0x3F800000, 0x80000000, 0xFF800000), (VFRECMUL, 0xFF800000, 0x3F800000, 0xFF800000),
    (VFRECMUL, 0xBF800000, 0xFF800000, 0x00000000), (VFRECMUL, 0x80000000, 0x3F800000, 0x80000000),
    (VFRECMUL, 0x3F800000, 0x43800000, 0x3B800000), (VFRECMUL, 0x40F00000, 0x40F00000, 0x3F800000),
    (VFRSQRT, 0x00000000, 0, 0x7F800000), (VFRSQRT, 0x80000001, 0, 0xFF800000),
    (VFRSQRT, 0xBF800000, 0, 0x7FC00000), (VFRSQRT, 0xFF800000, 0, 0x7FC00000),
    (VFRSQRT, 0x7F800000, 0, 0x00000000), (VFRSQRT, 0x40000000, 0, 0x3F350000),
    (VFRSQRTMUL, 0x3F800000, 0xBF800000, 0x7FC00000), (VFRSQRTMUL, 0x00000000, 0x00000000, 0x7FC00000),
    (VFRSQRTMUL, 0x7F800000, 0x7F800000, 0x7FC00000), (VFRSQRTMUL, 0xBF800000, 0x00000000, 0xFF800000),
    (VFRSQRTMUL, 0x3F800000, 0x80000000, 0xFF800000), (VFRSQRTMUL, 0xFF800000, 0x3F800000, 0xFF800000),
    (VFRSQRTMUL, 0xBF800000, 0x7F800000, 0x80000000), (VFRSQRTMUL, 0x80000000, 0x3F800000, 0x80000000),
    (VFRSQRTMUL, 0xC0000000, 0x3F000000, 0xC0350000),
    (VFGELU, 0x7F800000, 0, 0x7F800000), (VFGELU, 0xFF800000, 0, 0x00000000),
    (VFGELU, 0xFFC00000, 0, 0x7FC00000), (VFGELU, 0x00000000, 0, 0xBC3E0000),
    (VFGELU, 0x80000005, 0, 0xBC3E0000), (VFGELU, 0x3F800000, 0, 0x3F5D0000),
    (VFGELU, 0xC0400000, 0, 0xBA010000), (VFGELU, 0xC0400001, 0, 0x00000000),
    (VFGELU, 0x40400000, 0, 0x40400000), (VFGELU, 0x7F7F8000, 0, 0x7F800000),
]


def check_fp_specials(model, report):
    wrong = []
    for funct6, operand, scalar, expected in FP_SPECIAL_CASES:
        got = int(model.run(funct6, [operand], scalar)[0])
        if got != expected:
            wrong.append(f"0x{funct6:02x}(0x{operand:08x}, 0x{scalar:08x}) = 0x{got:08x}, "
                         f"expected 0x{expected:08x}")
    report.expect("FP special results", not wrong,
                  f"{len(FP_SPECIAL_CASES)} cases" + ("" if not wrong else ": " + "; ".join(wrong[:4])))


def write_rst(path, rows):
    lines = [".. list-table:: Measured worst errors",
             "   :header-rows: 1",
             "",
             "   * - Check",
             "     - Measure",
             "     - Bound",
             "     - Worst",
             "     - At"]
    for name, measure, bound, worst, where in rows:
        lines += [f"   * - ``{name.split()[0]}`` {' '.join(name.split()[1:])}".rstrip(),
                  f"     - {measure}",
                  f"     - 2^{np.log2(bound):.0f}" if bound != BOUND_GELU else f"     - {bound}",
                  f"     - {worst:.2e}",
                  f"     - {where}"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", required=True, help="shared library of the NLU model")
    parser.add_argument("--rst", help="write the measured errors as reStructuredText")
    args = parser.parse_args()

    report = Report()
    try:
        model = Model(args.lib)
        for step in (check_gelu, check_exp, check_recmul, check_rsqrt, check_rsqrtmul,
                     check_softmax, check_fp_specials, check_fp_gelu, check_fp_rsqrt, check_fp_softmax):
            step(model, report)
        if args.rst:
            write_rst(args.rst, report.rows)
    except Exception as error:
        print(f"FAIL  could not complete the check: {error!r}")
        report.failed += 1

    print(f"nlu-accuracy: {report.passed} passed, {report.failed} failed")
    return 0 if report.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
