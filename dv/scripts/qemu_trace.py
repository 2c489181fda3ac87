#!/usr/bin/env python3
"""Turn a QEMU execution log into the reference model's commit-log format."""

# The log must come from qemu-system-riscv32 with one instruction per block
# and -d in_asm,cpu,int,nochain (plus vpu for vector registers), so that the
# state is dumped before every instruction. An instruction's register write is
# read from the dump that follows it.

import argparse
import re
import subprocess
import sys

DUMP_PC = re.compile(r"^ pc\s+([0-9a-f]+)")
DUMP_REG = re.compile(r"\bx(\d+)/\w+\s+([0-9a-f]+)")
DUMP_CSR = re.compile(r"^ (mstatus|vl|vtype|vstart)\s+([0-9a-f]+)\s*$")
DUMP_VREG = re.compile(r"^ v(\d+)\s+([0-9a-f]+)\s*$")
INSN = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]+)\s")
TRAP = re.compile(r"riscv_cpu_do_interrupt: hart:(\d+), async:(\d), cause:([0-9a-f]+), epc:0x([0-9a-f]+), "
                  r"tval:0x([0-9a-f]+)")

MRET = 0x30200073


class State:
    def __init__(self):
        self.pc = None
        self.x = [0] * 32
        self.csr = {}
        self.v = {}


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def scalar_rd(insn):
    """Destination register of a scalar instruction, or None."""
    if insn & 3 != 3:
        quadrant = insn & 3
        funct3 = bits(insn, 15, 13)
        rd = bits(insn, 11, 7)
        rd_p = 8 + bits(insn, 4, 2)
        rs1_p = 8 + bits(insn, 9, 7)
        if quadrant == 0:
            return rd_p if funct3 in (0, 2) else None
        if quadrant == 1:
            if funct3 in (0, 2, 3):
                return rd
            if funct3 == 1:
                return 1
            if funct3 == 4:
                return rs1_p
            return None
        if funct3 in (0, 2):
            return rd
        if funct3 == 4:
            if bits(insn, 6, 2) != 0:
                return rd
            if bits(insn, 12, 12) and rd != 0:
                return 1
        return None
    opcode = insn & 0x7F
    rd = bits(insn, 11, 7)
    if opcode in (0x37, 0x17, 0x6F, 0x67, 0x03, 0x13, 0x33, 0x2F):
        return rd
    if opcode == 0x73 and bits(insn, 14, 12) not in (0, 4):
        return rd
    if opcode == 0x57:
        funct3 = bits(insn, 14, 12)
        if funct3 == 7:
            return rd
        if funct3 == 2 and bits(insn, 31, 26) == 0x10:
            return rd
    return None


def vector_destination(insn, state):
    """First register and count of a vector destination group, or None."""
    opcode = insn & 0x7F
    vtype = state.csr.get("vtype", 0)
    sew = 8 << bits(vtype, 5, 3)
    lmul = 1 << bits(vtype, 2, 0)
    vd = bits(insn, 11, 7)
    if opcode == 0x07:
        mop = bits(insn, 27, 26)
        if mop == 0 and bits(insn, 24, 20) == 0x0B:
            return vd, 1
        eew = {0: 8, 5: 16, 6: 32}.get(bits(insn, 14, 12), sew)
        data_bits = sew if mop in (1, 3) else eew
        return vd, max(1, data_bits * lmul // sew)
    if opcode != 0x57:
        return None
    funct3 = bits(insn, 14, 12)
    funct6 = bits(insn, 31, 26)
    if funct3 == 7:
        return None
    if funct3 == 2:
        if funct6 == 0x10:
            return None
        if funct6 <= 0x07 or 0x18 <= funct6 <= 0x1F:
            return vd, 1
        return vd, lmul
    if funct3 == 6:
        return (vd, 1) if funct6 == 0x10 else (vd, lmul)
    if funct3 == 0 and funct6 in (0x30, 0x31):
        return vd, 1
    if 0x18 <= funct6 <= 0x1F:
        return vd, 1
    return vd, lmul


def scalar_store(insn, state):
    """Address, data and size of a scalar store, or None."""
    if insn & 3 != 3:
        quadrant = insn & 3
        funct3 = bits(insn, 15, 13)
        if quadrant == 0 and funct3 == 6:
            rs1 = 8 + bits(insn, 9, 7)
            rs2 = 8 + bits(insn, 4, 2)
            imm = (bits(insn, 5, 5) << 6) | (bits(insn, 12, 10) << 3) | (bits(insn, 6, 6) << 2)
            return (state.x[rs1] + imm) & 0xFFFFFFFF, state.x[rs2], 4
        if quadrant == 2 and funct3 == 6:
            rs2 = bits(insn, 6, 2)
            imm = (bits(insn, 8, 7) << 6) | (bits(insn, 12, 9) << 2)
            return (state.x[2] + imm) & 0xFFFFFFFF, state.x[rs2], 4
        return None
    if insn & 0x7F != 0x23:
        return None
    funct3 = bits(insn, 14, 12)
    imm = sext((bits(insn, 31, 25) << 5) | bits(insn, 11, 7), 12)
    size = 1 << funct3
    data = state.x[bits(insn, 24, 20)] & ((1 << (8 * size)) - 1)
    return (state.x[bits(insn, 19, 15)] + imm) & 0xFFFFFFFF, data, size


def read_elf_words(elf):
    """Instruction halfwords of the program, for instructions QEMU did not disassemble."""
    dump = subprocess.run(["riscv64-unknown-elf-objdump", "-d", elf], check=True, capture_output=True, text=True)
    words = {}
    for line in dump.stdout.splitlines():
        match = re.match(r"^\s*([0-9a-f]+):\s+([0-9a-f]{4,8})\s", line)
        if match:
            words[int(match.group(1), 16)] = int(match.group(2), 16)
    return words


def read_entry(elf):
    header = subprocess.run(["riscv64-unknown-elf-readelf", "-h", elf], check=True, capture_output=True, text=True)
    match = re.search(r"Entry point address:\s+0x([0-9a-f]+)", header.stdout)
    return int(match.group(1), 16)


def parse(log_path):
    """Yield ('insn', pc, word), ('state', State) and ('trap', async, cause, epc, tval) in log order."""
    state = None
    with open(log_path, errors="replace") as log:
        for line in log:
            if not line.startswith(" "):
                # Anything but an indented dump line ends the current dump
                if state is not None:
                    yield ("state", state)
                    state = None
                if line.startswith("0x"):
                    match = INSN.match(line)
                    if match:
                        yield ("insn", int(match.group(1), 16), int(match.group(2), 16))
                elif line.startswith("riscv_cpu_do_interrupt"):
                    match = TRAP.search(line)
                    if match:
                        yield ("trap", match.group(2) == "1", int(match.group(3), 16), int(match.group(4), 16),
                               int(match.group(5), 16))
                continue
            match = DUMP_PC.match(line)
            if match:
                if state is not None:
                    yield ("state", state)
                state = State()
                state.pc = int(match.group(1), 16)
                continue
            if state is None:
                continue
            if line.startswith(" x"):
                for reg, value in DUMP_REG.findall(line):
                    state.x[int(reg)] = int(value, 16)
                continue
            match = DUMP_CSR.match(line)
            if match:
                state.csr[match.group(1)] = int(match.group(2), 16)
                continue
            match = DUMP_VREG.match(line)
            if match:
                state.v[int(match.group(1))] = match.group(2)
    if state is not None:
        yield ("state", state)


def format_record(hart, priv, state, after, insn, trap):
    length = 4 if insn & 3 == 3 else 2
    text = f"{hart} {priv} 0x{state.pc:08x} (0x{insn:0{2 * length}x})"
    if trap is None:
        rd = scalar_rd(insn)
        if rd:
            text += f" x{rd} 0x{after.x[rd]:08x}"
    if trap is None or (insn & 0x7F) == 0x07:
        group = vector_destination(insn, state) if insn & 3 == 3 else None
        if group and not (trap is not None and trap[0] == 2):
            first, count = group
            for reg in range(first, min(32, first + count)):
                text += f" v{reg} 0x{after.v.get(reg, '0')}"
    if trap is None:
        store = scalar_store(insn, state)
        if store:
            address, data, size = store
            text += f" mem 0x{address:08x} 0x{data:0{2 * size}x}"
    else:
        text += f" trap 0x{trap[0]:08x} 0x{trap[1]:08x}"
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log", help="QEMU log file")
    parser.add_argument("--elf", required=True, help="program that QEMU ran")
    parser.add_argument("--hart", type=int, default=0)
    parser.add_argument("--output", "-o", help="commit log to write (standard output)")
    args = parser.parse_args()

    words = read_elf_words(args.elf)
    entry = read_entry(args.elf)
    output = open(args.output, "w") if args.output else sys.stdout

    priv = 3
    started = False
    previous = None
    pending_traps = []
    for item in parse(args.log):
        kind = item[0]
        if kind == "insn":
            words[item[1]] = item[2]
            continue
        if kind == "trap":
            pending_traps.append(item[1:])
            continue

        state = item[1]
        if not started:
            if state.pc != entry:
                continue
            started = True
            pending_traps = []
        if previous is not None:
            insn = words.get(previous.pc)
            if insn is None:
                sys.exit(f"qemu_trace: no instruction word for pc 0x{previous.pc:08x}")
            exception = None
            interrupt = None
            fetch_fault = None
            for is_async, cause, epc, tval in pending_traps:
                if is_async:
                    interrupt = (cause, epc)
                elif epc == previous.pc:
                    exception = (cause, tval)
                else:
                    fetch_fault = (cause, epc, tval)
            print(format_record(args.hart, priv, previous, state, insn, exception), file=output)
            if exception is not None:
                priv = 3
            elif insn == MRET:
                priv = 3 if bits(previous.csr.get("mstatus", 0), 12, 11) == 3 else 0
            if fetch_fault is not None:
                # The faulting fetch never produced a state dump of its own
                cause, epc, tval = fetch_fault
                print(f"{args.hart} {priv} 0x{epc:08x} (0x00000000) trap 0x{cause:08x} 0x{tval:08x}", file=output)
                priv = 3
            if interrupt is not None:
                cause, epc = interrupt
                print(f"{args.hart} {priv} 0x{epc:08x} interrupt 0x{cause | 0x80000000:08x}", file=output)
                priv = 3
        pending_traps = []
        previous = state

    if not started:
        sys.exit(f"qemu_trace: the log never reaches the entry point 0x{entry:08x}")
    if output is not sys.stdout:
        output.close()


if __name__ == "__main__":
    main()
