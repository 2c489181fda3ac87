#!/usr/bin/env python3
"""Write a random RV32IMC program for the scalar-core testbench and QEMU."""

import argparse
import pathlib
import random

# QEMU has no memory at the shared-memory and L2 addresses, so its build of a
# program keeps those windows in DRAM. The bases are loaded from a data word
# to keep the instruction stream identical, and the qemu-map tag tells the
# test runner where the windows really are.
WINDOW = 1024
LOCAL_BASE = 0x1000_0000
L2_BASE = 0x1C00_0000
QEMU_LOCAL_BASE = 0x8040_0000
QEMU_L2_BASE = 0x8041_0000

# s0, s1 and s2 hold the local, DRAM and L2 bases, s3 counts loops and sp
# and gp belong to the runtime
POOL = ["ra", "tp", "t0", "t1", "t2", "a0", "a1", "a2", "a3", "a4", "a5", "a6", "a7",
        "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11", "t3", "t4", "t5", "t6"]
COMPRESSED_POOL = ["a0", "a1", "a2", "a3", "a4", "a5"]
BASES = {"local": "s0", "dram": "s1", "l2": "s2"}

ALU_RR = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and"]
ALU_RI = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_RI = ["slli", "srli", "srai"]
MULDIV = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
LOADS = [("lb", 1), ("lh", 2), ("lw", 4), ("lbu", 1), ("lhu", 2)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
SPECIAL = [0, 1, -1, 2, 0x7FFFFFFF, -0x80000000, 0x80, 0xFF, 0xFFFF, 0x8000, 0x7FFF, -2]


class Program:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.labels = 0
        self.rvc = True

    def emit(self, text):
        self.lines.append("  " + text)

    def label(self):
        self.labels += 1
        return f".Lr{self.labels}"

    def reg(self, allow_zero=False):
        if allow_zero and self.rng.random() < 0.04:
            return "zero"
        # Favour the registers that compressed forms can name
        if self.rng.random() < 0.4:
            return self.rng.choice(COMPRESSED_POOL)
        return self.rng.choice(POOL)

    def immediate(self):
        if self.rng.random() < 0.4:
            return self.rng.randrange(-32, 32)
        return self.rng.randrange(-2048, 2048)

    def value(self):
        if self.rng.random() < 0.4:
            return self.rng.choice(SPECIAL)
        return self.rng.randrange(-(1 << 31), 1 << 31)

    # Straight-line instructions, safe inside loops and skipped blocks
    def alu(self):
        kind = self.rng.random()
        rd = self.reg(allow_zero=True)
        # A destination that is also the first source can take a compressed form
        rs1 = rd if rd != "zero" and self.rng.random() < 0.4 else self.reg()
        if kind < 0.45:
            self.emit(f"{self.rng.choice(ALU_RR)} {rd}, {rs1}, {self.reg()}")
        elif kind < 0.75:
            self.emit(f"{self.rng.choice(ALU_RI)} {rd}, {rs1}, {self.immediate()}")
        elif kind < 0.9:
            self.emit(f"{self.rng.choice(SHIFT_RI)} {rd}, {rs1}, {self.rng.randrange(32)}")
        elif kind < 0.95:
            self.emit(f"lui {rd}, {self.rng.randrange(1 << 20)}")
        else:
            self.emit(f"auipc {rd}, {self.rng.randrange(1 << 20)}")

    def muldiv(self):
        op = self.rng.choice(MULDIV)
        rs1 = self.reg()
        rs2 = self.reg()
        if self.rng.random() < 0.3:
            if op.startswith(("div", "rem")) and self.rng.random() < 0.5:
                self.emit(f"li {rs1}, {-0x80000000 if self.rng.random() < 0.5 else self.value()}")
                self.emit(f"li {rs2}, {self.rng.choice([0, -1])}")
            else:
                self.emit(f"li {rs2}, {self.value()}")
        self.emit(f"{op} {self.reg(allow_zero=True)}, {rs1}, {rs2}")

    def offset(self, size):
        if self.rng.random() < 0.3:
            return self.rng.randrange(0, 32) * size
        return self.rng.randrange(0, WINDOW // size) * size

    def memory(self):
        region = self.rng.choice(["local", "local", "dram", "l2"])
        base = BASES[region]
        if self.rng.random() < 0.55:
            op, size = self.rng.choice(LOADS)
            self.emit(f"{op} {self.reg(allow_zero=True)}, {self.offset(size)}({base})")
        else:
            op, size = self.rng.choice(STORES)
            self.emit(f"{op} {self.reg()}, {self.offset(size)}({base})")

    def compressed(self):
        kind = self.rng.randrange(14)
        rd = self.rng.choice(COMPRESSED_POOL)
        rs = self.rng.choice(COMPRESSED_POOL)
        if kind == 0:
            self.emit(f"c.addi {self.reg()}, {self.rng.choice([-32, -1, 1, 5, 31])}")
        elif kind == 1:
            self.emit(f"c.li {self.reg()}, {self.rng.randrange(-32, 32)}")
        elif kind == 2:
            self.emit(f"c.lui {self.reg()}, {self.rng.choice([1, 7, 31, 0xFFFE0, 0xFFFFF])}")
        elif kind == 3:
            self.emit(f"c.slli {self.reg()}, {self.rng.randrange(1, 32)}")
        elif kind == 4:
            self.emit(f"c.{self.rng.choice(['srli', 'srai'])} {rd}, {self.rng.randrange(1, 32)}")
        elif kind == 5:
            self.emit(f"c.andi {rd}, {self.rng.randrange(-32, 32)}")
        elif kind == 6:
            self.emit(f"c.{self.rng.choice(['sub', 'xor', 'or', 'and'])} {rd}, {rs}")
        elif kind == 7:
            self.emit(f"c.mv {self.reg()}, {self.reg()}")
        elif kind == 8:
            self.emit(f"c.add {self.reg()}, {self.reg()}")
        elif kind == 9:
            base = self.rng.choice(["s0", "s1"])
            self.emit(f"c.lw {rd}, {self.rng.randrange(32) * 4}({base})")
        elif kind == 10:
            base = self.rng.choice(["s0", "s1"])
            self.emit(f"c.sw {rs}, {self.rng.randrange(32) * 4}({base})")
        elif kind == 11:
            self.emit(f"c.lwsp {self.reg()}, {self.rng.randrange(64) * 4}(sp)")
        elif kind == 12:
            self.emit(f"c.swsp {self.reg()}, {self.rng.randrange(64) * 4}(sp)")
        else:
            self.emit(f"c.addi4spn {rd}, sp, {self.rng.randrange(1, 256) * 4}")

    def straight(self):
        choice = self.rng.random()
        if choice < 0.3:
            self.alu()
        elif choice < 0.45:
            self.muldiv()
        elif choice < 0.8:
            self.memory()
        elif choice < 0.95:
            if self.rvc:
                self.compressed()
            else:
                self.alu()
        else:
            self.emit(f"li {self.reg()}, {self.value()}")

    # Control flow
    def branch(self):
        target = self.label()
        if self.rvc and self.rng.random() < 0.3:
            self.emit(f"c.{self.rng.choice(['beqz', 'bnez'])} {self.rng.choice(COMPRESSED_POOL)}, {target}")
        else:
            rs1 = self.reg()
            rs2 = rs1 if self.rng.random() < 0.2 else self.reg()
            self.emit(f"{self.rng.choice(BRANCHES)} {rs1}, {rs2}, {target}")
        for _ in range(self.rng.randrange(1, 4)):
            self.straight()
        self.lines.append(f"{target}:")

    def loop(self):
        start = self.label()
        self.emit(f"li s3, {self.rng.randrange(1, 6)}")
        self.lines.append(f"{start}:")
        for _ in range(self.rng.randrange(2, 7)):
            self.straight()
        self.emit("addi s3, s3, -1")
        self.emit(f"bnez s3, {start}")

    def jump(self):
        target = self.label()
        kind = self.rng.randrange(4)
        if not self.rvc and kind in (1, 2):
            kind = 0
        if kind == 0:
            self.emit(f"jal {self.reg()}, {target}")
        elif kind == 1:
            self.emit(f"c.j {target}")
        elif kind == 2:
            self.emit(f"c.jal {target}")
        else:
            link = self.reg()
            self.emit(f"la {link}, {target}")
            if self.rvc and self.rng.random() < 0.5:
                self.emit(f"c.jalr {link}")
            else:
                self.emit(f"jalr {self.reg()}, 0({link})")
        for _ in range(self.rng.randrange(0, 3)):
            self.straight()
        self.lines.append(f"{target}:")

    def block(self):
        choice = self.rng.random()
        if choice < 0.8:
            self.straight()
        elif choice < 0.9:
            self.branch()
        elif choice < 0.95:
            self.loop()
        else:
            self.jump()


def window_words(rng):
    return [rng.randrange(1 << 32) for _ in range(WINDOW // 4)]


def data_table(name, words):
    lines = ["  .align 4", f"{name}:"]
    for index in range(0, len(words), 4):
        lines.append("  .word " + ", ".join(f"0x{word:08x}" for word in words[index:index + 4]))
    return lines


def generate(seed, length, local_delay):
    rng = random.Random(seed)
    program = Program(rng)

    # Registers, windows and a frame for the stack-relative forms
    program.emit("la t0, window_bases")
    program.emit("lw s0, 0(t0)")
    program.emit("lw s2, 4(t0)")
    program.emit("la s1, dram_window")
    program.emit("addi sp, sp, -256")
    for name, base in (("local_init", "s0"), ("l2_init", "s2")):
        copy = program.label()
        program.emit(f"la t0, {name}")
        program.emit(f"mv t1, {base}")
        program.emit(f"li t2, {WINDOW // 4}")
        program.lines.append(f"{copy}:")
        program.emit("lw t3, 0(t0)")
        program.emit("sw t3, 0(t1)")
        program.emit("addi t0, t0, 4")
        program.emit("addi t1, t1, 4")
        program.emit("addi t2, t2, -1")
        program.emit(f"bnez t2, {copy}")
    for register in POOL:
        program.emit(f"li {register}, {program.value()}")

    # Body, with stretches of 32-bit encodings only
    for _ in range(length):
        if rng.random() < (0.02 if program.rvc else 0.08):
            program.rvc = not program.rvc
            program.lines.append("  .option rvc" if program.rvc else "  .option norvc")
        program.block()
    program.lines.append("  .option rvc")
    program.emit("addi sp, sp, 256")
    program.emit("fm_pass")

    # The mapped windows are wider than the accessed ones because pointers
    # also run one past the end
    mapping = f"0x{QEMU_LOCAL_BASE:x}:0x{LOCAL_BASE:x}:0x{4 * WINDOW:x},0x{QEMU_L2_BASE:x}:0x{L2_BASE:x}:0x{4 * WINDOW:x}"
    tags = f"qemu=compare qemu-map={mapping}"
    options = f"--seed {seed} --length {length}"
    if local_delay:
        tags += f" core-args=local_delay={local_delay}"
        options += f" --local-delay {local_delay}"
    text = [f"# fm-test: {tags}",
            f"# Generated by dv/tb/core/gen_random.py {options}",
            '#include "fm_test.h"',
            "",
            "  .text",
            "  .globl main",
            "main:"]
    text += program.lines
    text += ["",
             "  .data",
             "  .align 4",
             "window_bases:",
             "#ifdef FM_TARGET_QEMU",
             f"  .word 0x{QEMU_LOCAL_BASE:08x}, 0x{QEMU_L2_BASE:08x}",
             "#else",
             "  .word FM_TCDM_BASE, FM_L2_BASE",
             "#endif"]
    text += data_table("dram_window", window_words(rng))
    text += data_table("local_init", window_words(rng))
    text += data_table("l2_init", window_words(rng))
    return "\n".join(text) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--length", type=int, default=800, help="random blocks in the body")
    parser.add_argument("--local-delay", type=int,
                        help="percent of local shared-memory responses that the testbench delays "
                             "(default 40 for even seeds and 0 for odd ones)")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    path = pathlib.Path(args.output)
    path.parent.mkdir(parents=True, exist_ok=True)
    local_delay = args.local_delay
    if local_delay is None:
        local_delay = 0 if args.seed % 2 else 40
    path.write_text(generate(args.seed, args.length, local_delay))


if __name__ == "__main__":
    main()
