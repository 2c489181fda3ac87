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
ROW = 256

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

    def run(self, funct6, operand, scalar):
        operand = np.ascontiguousarray(np.asarray(operand, dtype=np.int64) & 0xFFFFFFFF,
                                       dtype=np.uint32)
        scalar = np.ascontiguousarray(
            np.broadcast_to(np.asarray(scalar, dtype=np.int64) & 0xFFFFFFFF, operand.shape),
            dtype=np.uint32)
        result = np.zeros(operand.shape, dtype=np.uint32)
        self.lib.fm_nlu_batch(funct6, operand, scalar, result, operand.size)
        return result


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
                     check_softmax):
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
