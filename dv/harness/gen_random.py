#!/usr/bin/env python3
"""Write a random test program for the cores of cluster 0."""

import argparse
import random

CORES = 4
WINDOW = 1024
SIGNATURE = 5120
VLEN_MAX = 256
LOG_ENTRIES = 32

POOL = ["t0", "t1", "t2", "a0", "a1", "a2", "a3", "a4", "a5", "a6", "a7",
        "s6", "s7", "s8", "s9", "s10", "s11", "t3", "t4"]
BASES = {"local": "s0", "dram": "s1", "l2": "s2", "remote": "s3"}
VECTOR_BASES = ["local", "dram", "remote"]

ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
          "mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_RI = ["slli", "srli", "srai"]
LOADS = [("lb", 1), ("lh", 2), ("lw", 4), ("lbu", 1), ("lhu", 2)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4)]
AMOS = ["amoadd.w", "amoswap.w", "amoxor.w", "amoand.w", "amoor.w", "amomin.w", "amomax.w",
        "amominu.w", "amomaxu.w"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
SPECIAL = [0, 1, -1, 0x7FFFFFFF, -0x80000000, 0x80, 0xFF, 0xFFFF, 0x8000]

V_ARITH_VV = ["vadd", "vsub", "vand", "vor", "vxor", "vmin", "vmax", "vminu", "vmaxu",
              "vmul", "vmulh", "vmulhu", "vsll", "vsrl", "vsra"]
V_ARITH_VX = V_ARITH_VV + ["vrsub"]
V_ARITH_VI = ["vadd", "vand", "vor", "vxor", "vrsub", "vsll", "vsrl", "vsra"]
V_COMPARE = ["vmseq", "vmsne", "vmslt", "vmsltu", "vmsle", "vmsleu"]
V_REDUCE = ["vredsum", "vredmax", "vredmaxu", "vredmin", "vredminu", "vredand", "vredor", "vredxor"]
V_MASK_LOGIC = ["vmand", "vmnand", "vmandn", "vmor", "vmnor", "vmorn", "vmxor", "vmxnor"]

# Floating-point custom-0 instructions by funct6. They need SEW 32, so each
# group of them sets it and puts the previous SEW and LMUL back afterwards.
FP_BINARY = {"vfadd": 0x20, "vfsub": 0x21, "vfmul": 0x22, "vfmin": 0x23, "vfmax": 0x24, "vfmacc": 0x25,
             "vfdot2": 0x26, "vfdot4.e4m3": 0x27, "vfdot4.e5m2": 0x28}
FP_CVT = 0x29
FP_REDUCE = {"vfredsum": 0x2C, "vfredmax": 0x2D, "vfredmin": 0x2E}
FP_NLU_VX = {"vfexp": 0x30, "vfrecmul": 0x31, "vfrsqrtmul": 0x33}
FP_NLU_UNARY = {"vfrsqrt": 0x32, "vfgelu": 0x34}
FP_SPECIAL = [0x00000000, 0x80000000, 0x00000001, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F7FFFFF, 0x00800000,
              0x3F800000, 0xBF800000, 0x40400000, 0xC0066666, 0x43E00000, 0x47600000, 0x4F000000, 0x3F808000]
# Share of generator steps that are followed by a floating-point group
FP_SHARE = 0.06


class Body:
    def __init__(self, rng, core, errors, fp_rng):
        self.rng = rng
        self.core = core
        self.errors = errors
        self.lines = []
        self.label = 0
        self.sew = 32
        self.lmul = 1
        # The floating-point groups draw from their own source, so that the
        # rest of the program stays as it was without them
        self.fp_rng = fp_rng
        self.fp_lines = 0

    def emit(self, text):
        self.lines.append("  " + text)

    def fresh_label(self):
        self.label += 1
        return f".Lc{self.core}_{self.label}"

    def reg(self):
        return self.rng.choice(POOL)

    def value(self):
        if self.rng.random() < 0.3:
            return self.rng.choice(SPECIAL)
        return self.rng.randrange(-0x80000000, 0x80000000)

    # Scalar

    def alu(self):
        kind = self.rng.random()
        if kind < 0.45:
            self.emit(f"{self.rng.choice(ALU_RR)} {self.reg()}, {self.reg()}, {self.reg()}")
        elif kind < 0.7:
            self.emit(f"{self.rng.choice(ALU_RI)} {self.reg()}, {self.reg()}, {self.rng.randrange(-2048, 2048)}")
        elif kind < 0.85:
            self.emit(f"{self.rng.choice(SHIFT_RI)} {self.reg()}, {self.reg()}, {self.rng.randrange(32)}")
        elif kind < 0.95:
            self.emit(f"li {self.reg()}, {self.value()}")
        else:
            self.emit(f"lui {self.reg()}, {self.rng.randrange(1 << 20)}")

    def offset(self, size, span=None):
        span = span or size
        return self.rng.randrange(0, (WINDOW - span) // size + 1) * size

    def load_store(self):
        window = self.rng.choice(list(BASES))
        if self.rng.random() < 0.5:
            name, size = self.rng.choice(LOADS)
            self.emit(f"{name} {self.reg()}, {self.offset(size)}({BASES[window]})")
        else:
            name, size = self.rng.choice(STORES)
            self.emit(f"{name} {self.reg()}, {self.offset(size)}({BASES[window]})")

    def atomic(self):
        if self.rng.random() < 0.6:
            base = BASES[self.rng.choice(["local", "remote"])]
            self.emit(f"addi t5, {base}, {self.offset(4)}")
            self.emit(f"{self.rng.choice(AMOS)} {self.reg()}, {self.reg()}, (t5)")
        else:
            # LR/SC retried until it succeeds, so the outcome does not depend on timing
            retry = self.fresh_label()
            target = self.reg()
            self.emit(f"addi t5, s0, {self.offset(4)}")
            self.lines.append(f"{retry}:")
            self.emit(f"lr.w {target}, (t5)")
            self.emit(f"addi t6, {target}, {self.rng.randrange(-2048, 2048)}")
            self.emit("sc.w t6, t6, (t5)")
            self.emit(f"bnez t6, {retry}")

    def branch(self):
        skip = self.fresh_label()
        self.emit(f"{self.rng.choice(BRANCHES)} {self.reg()}, {self.reg()}, {skip}")
        for _ in range(self.rng.randrange(1, 4)):
            self.alu()
        self.lines.append(f"{skip}:")

    def misc(self):
        kind = self.rng.random()
        if kind < 0.4:
            self.emit("fence")
        elif kind < 0.8:
            self.emit(f"csrrw {self.reg()}, mscratch, {self.reg()}")
        else:
            self.emit(f"csrr {self.reg()}, vl")

    # Vector

    def vlmax(self, sew=None, lmul=None):
        return VLEN_MAX * (lmul or self.lmul) // (sew or self.sew)

    def vsetvli(self, sew=None, lmul=None):
        self.sew = sew or self.rng.choice([8, 16, 32])
        self.lmul = lmul or self.rng.choice([1, 2, 4, 8])
        avl = self.rng.randrange(1, self.vlmax() + 1)
        self.emit(f"li t6, {avl}")
        self.emit(f"vsetvli t5, t6, e{self.sew}, m{self.lmul}, tu, mu")

    def group(self, avoid_mask=True):
        first = 1 if avoid_mask else 0
        return self.rng.randrange(first, 32 // self.lmul) * self.lmul

    def single(self):
        return self.rng.randrange(32)

    def vector_arith(self):
        vd, vs2, vs1 = self.group(), self.group(), self.group()
        kind = self.rng.random()
        masked = ", v0.t" if self.rng.random() < 0.2 else ""
        if kind < 0.35:
            self.emit(f"{self.rng.choice(V_ARITH_VV)}.vv v{vd}, v{vs2}, v{vs1}{masked}")
        elif kind < 0.6:
            self.emit(f"{self.rng.choice(V_ARITH_VX)}.vx v{vd}, v{vs2}, {self.reg()}{masked}")
        elif kind < 0.7:
            op = self.rng.choice(V_ARITH_VI)
            imm = self.rng.randrange(0, 32) if op in ("vsll", "vsrl", "vsra") else self.rng.randrange(-16, 16)
            self.emit(f"{op}.vi v{vd}, v{vs2}, {imm}{masked}")
        elif kind < 0.78:
            self.emit(f"vmacc.vv v{vd}, v{vs1}, v{vs2}{masked}")
        elif kind < 0.86:
            self.emit(f"vmerge.vvm v{vd}, v{vs2}, v{vs1}, v0")
        elif kind < 0.93:
            self.emit(f"vmv.v.x v{vd}, {self.reg()}")
        else:
            self.emit(f"vmv.v.v v{vd}, v{vs1}")

    def vector_mask(self):
        kind = self.rng.random()
        vs2, vs1 = self.group(), self.group()
        if kind < 0.5:
            compare = self.rng.choice(V_COMPARE)
            if self.rng.random() < 0.5:
                self.emit(f"{compare}.vv v0, v{vs2}, v{vs1}")
            else:
                self.emit(f"{compare}.vx v0, v{vs2}, {self.reg()}")
        elif kind < 0.7:
            self.emit(f"{self.rng.choice(V_MASK_LOGIC)}.mm v{self.single()}, v{self.single()}, v{self.single()}")
        elif kind < 0.85:
            self.emit(f"vcpop.m {self.reg()}, v0")
        else:
            self.emit(f"vfirst.m {self.reg()}, v0")

    def vector_reduce(self):
        vs2 = self.group()
        vd, vs1 = self.single(), self.single()
        if self.sew < 32 and self.rng.random() < 0.4:
            op = self.rng.choice(["vwredsum", "vwredsumu"])
        else:
            op = self.rng.choice(V_REDUCE)
        self.emit(f"{op}.vs v{vd}, v{vs2}, v{vs1}")
        if op.startswith("vw"):
            self.vsetvli(sew=self.sew * 2, lmul=1)
        self.emit(f"vmv.x.s {self.reg()}, v{vd}")
        if self.rng.random() < 0.3:
            self.emit(f"vmv.s.x v{self.single()}, {self.reg()}")

    def vector_memory(self):
        window = self.rng.choice(VECTOR_BASES)
        size = self.sew // 8
        span = self.vlmax() * size
        vd = self.group()
        kind = self.rng.random()
        if kind < 0.45:
            self.emit(f"addi t6, {BASES[window]}, {self.offset(size, span)}")
            op = "vle" if self.rng.random() < 0.5 else "vse"
            self.emit(f"{op}{self.sew}.v v{vd}, (t6)")
        elif kind < 0.75:
            load = self.rng.random() < 0.5
            stride = size * self.rng.choice([1, 2, 3, 4])
            if self.rng.random() < 0.2:
                stride = 128
            if load and self.rng.random() < 0.15:
                stride = 0
            if (self.vlmax() - 1) * stride + size > WINDOW:
                stride = size
            self.emit(f"addi t6, {BASES[window]}, {self.offset(size, (self.vlmax() - 1) * stride + size)}")
            self.emit(f"li t5, {stride}")
            op = "vlse" if load else "vsse"
            self.emit(f"{op}{self.sew}.v v{vd}, (t6), t5")
        else:
            mask = {8: 0x7F, 16: 0xFE, 32: 0x3FC}[self.sew]
            index = self.group()
            while index == vd:
                index = self.group()
            self.emit(f"li t6, {mask}")
            self.emit(f"vand.vx v{index}, v{self.group()}, t6")
            self.emit(f"addi t6, {BASES[window]}, {self.offset(size, mask + size)}")
            op = self.rng.choice(["vluxei", "vloxei", "vsoxei"])
            self.emit(f"{op}{self.sew}.v v{vd}, (t6), v{index}")

    def custom(self):
        op = self.rng.choice(["vexp", "vrecmul", "vrsqrtmul", "vgelu", "vrsqrt", "vdot4", "vdot4u", "vrequant"])
        sew = 32 if op in ("vrsqrt", "vdot4", "vdot4u", "vrequant") else 16
        if self.sew != sew:
            self.vsetvli(sew=sew, lmul=self.lmul)
        vd, vs2 = self.group(), self.group()
        if op in ("vgelu", "vrsqrt"):
            self.emit(f"{op}_v {vd}, {vs2}")
        elif op in ("vdot4", "vdot4u"):
            if self.rng.random() < 0.5:
                self.emit(f"{op}_vv {vd}, {vs2}, {self.group()}")
            else:
                self.emit(f"{op}_vx {vd}, {vs2}, {self.reg_number()}")
        else:
            self.emit(f"{op}_vx {vd}, {vs2}, {self.reg_number()}")

    def reg_number(self):
        names = {"t0": 5, "t1": 6, "t2": 7, "a0": 10, "a1": 11, "a2": 12, "a3": 13, "a4": 14, "a5": 15,
                 "a6": 16, "a7": 17, "s6": 22, "s7": 23, "s8": 24, "s9": 25, "s10": 26, "s11": 27,
                 "t3": 28, "t4": 29}
        return names[self.reg()]

    # Floating point

    def fp_emit(self, text):
        self.emit(text)
        self.fp_lines += 1

    def fp_custom(self, funct6, funct3, vd, src1, vs2, masked, name):
        self.fp_emit(f"fm_custom 0x{funct6:02x}, {funct3}, {vd}, {src1}, {vs2}, {0 if masked else 1}  # {name}")

    def fp_group_register(self, lmul, avoid_mask=True):
        first = 1 if avoid_mask else 0
        return self.fp_rng.randrange(first, 32 // lmul) * lmul

    def fp_scalar(self):
        names = list(POOL)
        return self.fp_rng.choice(names)

    def fp_scalar_number(self, name):
        return {"t0": 5, "t1": 6, "t2": 7, "a0": 10, "a1": 11, "a2": 12, "a3": 13, "a4": 14, "a5": 15, "a6": 16,
                "a7": 17, "s6": 22, "s7": 23, "s8": 24, "s9": 25, "s10": 26, "s11": 27, "t3": 28, "t4": 29}[name]

    def fp_vsetvli(self, sew, lmul):
        avl = self.fp_rng.randrange(1, VLEN_MAX * lmul // sew + 1)
        self.fp_emit(f"li t6, {avl}")
        self.fp_emit(f"vsetvli t5, t6, e{sew}, m{lmul}, tu, mu")

    def fp_instruction(self, lmul):
        rng = self.fp_rng
        masked = rng.random() < 0.2
        vd = self.fp_group_register(lmul)
        vs2 = self.fp_group_register(lmul, avoid_mask=False)
        vs1 = self.fp_group_register(lmul, avoid_mask=False)
        kind = rng.random()
        if kind < 0.4:
            name = rng.choice(list(FP_BINARY))
            if rng.random() < 0.5:
                self.fp_custom(FP_BINARY[name], 0, vd, vs1, vs2, masked, f"{name}.vv")
            else:
                self.fp_custom(FP_BINARY[name], 4, vd, self.fp_scalar_number(self.fp_scalar()), vs2, masked,
                               f"{name}.vx")
        elif kind < 0.58:
            code = rng.randrange(8)
            self.fp_custom(FP_CVT, 2, vd, code, vs2, masked, f"vfcvt.v code {code}")
        elif kind < 0.72:
            name = rng.choice(list(FP_REDUCE))
            scalar_vd = rng.randrange(32)
            self.fp_custom(FP_REDUCE[name], 0, scalar_vd, rng.randrange(32), vs2, masked, f"{name}.vs")
            if rng.random() < 0.5:
                self.fp_emit(f"vmv.x.s {self.fp_scalar()}, v{scalar_vd}")
        elif kind < 0.86:
            name = rng.choice(list(FP_NLU_VX))
            self.fp_custom(FP_NLU_VX[name], 4, vd, self.fp_scalar_number(self.fp_scalar()), vs2, masked, f"{name}.vx")
        elif kind < 0.94:
            name = rng.choice(list(FP_NLU_UNARY))
            self.fp_custom(FP_NLU_UNARY[name], 2, vd, 0, vs2, masked, f"{name}.v")
        else:
            # a special value across a group, as an operand for what follows
            self.fp_emit(f"li t6, 0x{rng.choice(FP_SPECIAL):08x}")
            self.fp_emit(f"vmv.v.x v{vd}, t6")

    def fp_group(self):
        lmul = self.fp_rng.choice([1, 2, 4, 8])
        if self.fp_rng.random() < 0.08:
            # a floating-point instruction at another SEW, or an illegal
            # conversion code, traps and is skipped
            if self.fp_rng.random() < 0.7:
                self.fp_vsetvli(self.fp_rng.choice([8, 16]), lmul)
                self.fp_instruction(lmul)
            else:
                self.fp_vsetvli(32, lmul)
                code = self.fp_rng.randrange(8, 32)
                self.fp_custom(FP_CVT, 2, self.fp_group_register(lmul), code, self.fp_group_register(lmul), False,
                               f"vfcvt.v code {code}, illegal")
        self.fp_vsetvli(32, lmul)
        for _ in range(self.fp_rng.randrange(1, 5)):
            self.fp_instruction(lmul)
        self.fp_vsetvli(self.sew, self.lmul)

    # Traps

    def trap(self):
        kind = self.rng.random()
        if kind < 0.25:
            name, size = self.rng.choice([("lw", 4), ("lh", 2), ("sw", 4), ("sh", 2)])
            self.emit(f"{name} {self.reg()}, {self.offset(4, 8) + 1}({BASES[self.rng.choice(list(BASES))]})")
        elif kind < 0.4:
            self.emit("ecall")
        elif kind < 0.55:
            # vill from a reserved SEW, then a vector instruction that must trap
            self.emit("li t6, 0x18")
            self.emit("vsetvl t5, zero, t6")
            self.emit(f"vadd.vv v{self.single()}, v{self.single()}, v{self.single()}")
            self.vsetvli()
        elif kind < 0.7:
            if self.sew == 16:
                self.vsetvli(sew=32, lmul=self.lmul)
            self.emit(f"vgelu_v {self.group()}, {self.group()}")
        elif self.errors:
            self.bus_error()
        else:
            self.emit(f"addi t6, s0, {self.offset(4, 64) + 2}")
            self.emit(f"vle32.v v{self.rng.randrange(1, 32)}, (t6)" if self.sew == 32 and self.lmul == 1
                      else "lw t6, 0(t6)")

    def bus_error(self):
        kind = self.rng.random()
        window = self.rng.choice(["s4", "s5"])
        if kind < 0.35:
            name, size = self.rng.choice(LOADS)
            self.emit(f"{name} {self.reg()}, {self.offset(size)}({window})")
        elif kind < 0.7:
            name, size = self.rng.choice(STORES)
            self.emit(f"{name} {self.reg()}, {self.offset(size)}({window})")
        else:
            # elements below the window load, the first one inside it faults
            good = self.rng.randrange(1, 4)
            self.emit("li t6, 4")
            self.emit("vsetvli t5, t6, e32, m1, tu, mu")
            self.sew, self.lmul = 32, 1
            self.emit(f"addi t6, {window}, {-4 * good}")
            self.emit(f"vle32.v v{self.rng.randrange(1, 32)}, (t6)")

    def generate(self, length):
        self.vsetvli()
        weights = [("alu", 30), ("load_store", 18), ("atomic", 4), ("branch", 5), ("misc", 3),
                   ("vsetvli", 4), ("vector_arith", 12), ("vector_mask", 4), ("vector_reduce", 4),
                   ("vector_memory", 9), ("custom", 4), ("trap", 3)]
        names = [name for name, _ in weights]
        totals = [weight for _, weight in weights]
        while len(self.lines) - self.fp_lines < length:
            getattr(self, self.rng.choices(names, totals)[0])()
            if self.fp_rng.random() < FP_SHARE:
                self.fp_group()
        return self.lines


PROLOGUE = """\
# Random program, seed {seed}{errors_note}. Written by gen_random.py.
#include "fm_test.h"

  # The shared memory executes the A extension's encodings
  .option arch, +a

  .equ WINDOW, {window}
  .equ SIGNATURE, {signature}
  .equ LOG_ENTRIES, {log_entries}
  .equ SIG_REGS, 0
  .equ SIG_TRAPS, 128
  .equ SIG_VREGS, 768
  .equ SIG_LOCAL, 1792
  .equ SIG_L2, 2816
  .equ SIG_REMOTE, 3840
  .equ LOCAL_BASE, FM_TCDM_BASE + 0x2000
  .equ L2_WINDOWS, FM_L2_BASE + 0x10000
  .equ REMOTE_BASE, FM_TCDM_BASE + FM_TCDM_STRIDE + 0x2000
  .equ SLVERR_BASE, 0xA0000000
  .equ DECERR_BASE, 0xA0001000

  .text
  .globl main
main:
  li t0, FM_EBP_CLUSTER_ID
  lw t1, 0(t0)
  bnez t1, park
  li t0, FM_EBP_CORE_ID
  lw s10, 0(t0)
  csrr t0, vlenb
  srli s11, t0, 3
  bgeu s10, s11, park

  # core 0 sets up the end barrier, then lets the others go
  bnez s10, 1f
  li t1, 1
  sll t1, t1, s11
  addi t1, t1, -1
  li t0, FM_EBP_BAR_MASK(0)
  sw t1, 0(t0)
  andi t1, t1, -2
  li t0, FM_EBP_SW_EVENT
  sw t1, 0(t0)
  j 2f
1:
  li a0, FM_EVT_SOFTWARE
  call wait_event
2:

  # windows of this core
  slli s6, s10, 10
  li s0, LOCAL_BASE
  add s0, s0, s6
  la s1, rnd_dram
  add s1, s1, s6
  li s2, L2_WINDOWS
  add s2, s2, s6
  li s3, REMOTE_BASE
  add s3, s3, s6
  li s4, SLVERR_BASE
  li s5, DECERR_BASE
  la tp, rnd_cores
  li t1, SIGNATURE
  mul t1, t1, s10
  add tp, tp, t1
  addi tp, tp, SIG_TRAPS

  # shared memory and L2 hold no reset value, so every window starts from a copy
  la a0, rnd_init
  add a0, a0, s6
  mv a1, s0
  call copy_window
  mv a1, s2
  call copy_window
  mv a1, s3
  call copy_window

  # every vector register from the same data
  la t0, rnd_init
  li t1, -1
  vsetvli t2, t1, e32, m8, tu, mu
  vle32.v v0, (t0)
  vle32.v v8, (t0)
  vle32.v v16, (t0)
  vle32.v v24, (t0)
  csrw vstart, zero

  la t0, rnd_trap
  csrw mtvec, t0
{irq_enable}
  # scalar registers from the core's own values
  la t0, rnd_values
  slli t1, s10, 7
  add t0, t0, t1
  lw t1, 4(t0)
  lw t2, 8(t0)
  lw a0, 12(t0)
  lw a1, 16(t0)
  lw a2, 20(t0)
  lw a3, 24(t0)
  lw a4, 28(t0)
  lw a5, 32(t0)
  lw a6, 36(t0)
  lw a7, 40(t0)
  lw s6, 44(t0)
  lw s7, 48(t0)
  lw s8, 52(t0)
  lw s9, 56(t0)
  lw t3, 60(t0)
  lw t4, 64(t0)
  lw t0, 0(t0)

  beqz s10, body_0
  li t6, 1
  beq s10, t6, body_1
  li t6, 2
  beq s10, t6, body_2
  j body_3
"""

EPILOGUE = """\
finish:
  fence
  # posted store failures are reported a little after the fence
  li t6, 256
3:
  addi t6, t6, -1
  bnez t6, 3b
  csrci mstatus, 8

  addi t6, tp, -SIG_TRAPS
  sw t0, 0(t6)
  sw t1, 4(t6)
  sw t2, 8(t6)
  sw a0, 12(t6)
  sw a1, 16(t6)
  sw a2, 20(t6)
  sw a3, 24(t6)
  sw a4, 28(t6)
  sw a5, 32(t6)
  sw a6, 36(t6)
  sw a7, 40(t6)
  sw s6, 44(t6)
  sw s7, 48(t6)
  sw s8, 52(t6)
  sw s9, 56(t6)
  sw s10, 60(t6)
  sw s11, 64(t6)
  sw t3, 68(t6)
  sw t4, 72(t6)
  csrr t0, vl
  sw t0, 76(t6)
  csrr t0, vtype
  sw t0, 80(t6)
  # the handler's save slots depend on when an interrupt came
  sw zero, 0(tp)
  sw zero, 4(tp)
  sw zero, 8(tp)
  sw zero, 12(tp)

  li t0, FM_EBP_CORE_ID
  lw s10, 0(t0)
  li t1, -1
  vsetvli t2, t1, e32, m8, tu, mu
  slli t2, t2, 2
  addi t0, t6, SIG_VREGS
  vse32.v v0, (t0)
  add t0, t0, t2
  vse32.v v8, (t0)
  add t0, t0, t2
  vse32.v v16, (t0)
  add t0, t0, t2
  vse32.v v24, (t0)

  mv a0, s0
  addi a1, t6, SIG_LOCAL
  call copy_window
  mv a0, s2
  li a1, SIG_L2
  add a1, a1, t6
  call copy_window
  mv a0, s3
  li a1, SIG_REMOTE
  add a1, a1, t6
  call copy_window

  fence
  li t0, FM_EBP_BAR_ARRIVE(0)
  sw zero, 0(t0)
  li a0, FM_EVT_BARRIER(0)
  call wait_event
  bnez s10, park
  li a0, 0
  j fm_exit

park:
  wfi
  j park

wait_event:
  li t0, FM_EBP_EVT_MASK
  sw a0, 0(t0)
  li t0, FM_EBP_EVT_WAIT
  lw t1, 0(t0)
  li t0, FM_EBP_EVT_STATUS
  sw a0, 0(t0)
  ret

# Copies WINDOW bytes from a0 to a1 through v8 to v15. Uses t1 to t3.
copy_window:
  li t3, WINDOW / 4
  mv t2, a0
  mv t1, a1
4:
  vsetvli t0, t3, e32, m8, tu, mu
  vle32.v v8, (t2)
  vse32.v v8, (t1)
  sub t3, t3, t0
  slli t0, t0, 2
  add t2, t2, t0
  add t1, t1, t0
  bnez t3, 4b
  ret

# Logs an exception and skips its instruction, counts posted-store failures.
# tp points at the core's trap area: four save slots, the log count, the
# interrupt count, then LOG_ENTRIES entries of cause, tval, vstart and epc.
  .align 2
rnd_trap:
  sw t0, 0(tp)
  sw t1, 4(tp)
  sw t2, 8(tp)
  sw t3, 12(tp)
  csrr t0, mcause
  bltz t0, 7f
  lw t1, 16(tp)
  li t2, LOG_ENTRIES
  bgeu t1, t2, 6f
  slli t2, t1, 4
  add t2, t2, tp
  sw t0, 32(t2)
  csrr t3, mtval
  li t1, 2
  bne t0, t1, 5f
  # the value of mtval on an illegal instruction is left open
  li t3, 0
5:
  sw t3, 36(t2)
  csrr t3, vstart
  sw t3, 40(t2)
  csrr t3, mepc
  sw t3, 44(t2)
  lw t1, 16(tp)
6:
  addi t1, t1, 1
  sw t1, 16(tp)
  csrw vstart, zero
  csrr t0, mepc
  lhu t1, 0(t0)
  andi t1, t1, 3
  li t2, 3
  addi t0, t0, 2
  bne t1, t2, 8f
  addi t0, t0, 2
8:
  csrw mepc, t0
  j 9f
7:
  slli t1, t0, 1
  srli t1, t1, 1
  li t2, 16
  bne t1, t2, rnd_unexpected
  lw t1, 20(tp)
  addi t1, t1, 1
  sw t1, 20(tp)
  li t1, 0x10000
  csrc mip, t1
9:
  lw t0, 0(tp)
  lw t1, 4(tp)
  lw t2, 8(tp)
  lw t3, 12(tp)
  mret

rnd_unexpected:
  andi a0, t1, 0xff
  addi a0, a0, 0x200
  j fm_exit
"""


def data_section(rng):
    lines = ["", "  .data", "  .align 6", "rnd_init:"]
    for _ in range(CORES * WINDOW // 4):
        lines.append(f"  .word 0x{rng.getrandbits(32):08x}")
    lines.append("rnd_values:")
    for _ in range(CORES * 32):
        value = rng.choice(SPECIAL) & 0xFFFFFFFF if rng.random() < 0.3 else rng.getrandbits(32)
        lines.append(f"  .word 0x{value:08x}")
    lines += ["  .align 6", "  .globl rnd_signature", "rnd_signature:"]
    lines.append("rnd_dram:")
    for _ in range(CORES * WINDOW // 4):
        lines.append(f"  .word 0x{rng.getrandbits(32):08x}")
    lines.append("rnd_cores:")
    lines.append(f"  .zero {CORES * SIGNATURE}")
    lines += ["  .globl rnd_signature_end", "rnd_signature_end:", ""]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--length", type=int, default=1500, help="instructions per core")
    parser.add_argument("--errors", action="store_true", help="add bus errors from the error windows")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    irq_enable = ("  li t0, 0x10000\n  csrs mie, t0\n  csrsi mstatus, 8\n" if args.errors else "")
    text = PROLOGUE.format(seed=args.seed, errors_note=", with bus errors" if args.errors else "",
                           window=WINDOW, signature=SIGNATURE, log_entries=LOG_ENTRIES, irq_enable=irq_enable)
    lines = [text]
    for core in range(CORES):
        body = Body(random.Random(rng.getrandbits(64)), core, args.errors,
                    random.Random(f"floating point {args.seed} {core} {args.errors}"))
        lines.append(f"body_{core}:")
        lines += body.generate(args.length)
        lines.append("  j finish")
        lines.append("")
    lines.append(EPILOGUE)
    lines += data_section(rng)
    with open(args.output, "w") as output:
        output.write("\n".join(lines))


if __name__ == "__main__":
    main()
