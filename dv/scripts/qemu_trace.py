#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys

MASK64 = (1 << 64) - 1

OPCODE_LOAD = 0x03
OPCODE_LOAD_FP = 0x07
OPCODE_BRANCH = 0x63
OPCODE_JALR = 0x67
OPCODE_JAL = 0x6F

INT_LOAD_FUNCT3 = {0, 1, 2, 3, 4, 5, 6}
FP_LOAD_BITS = {2: 32, 3: 64}

QEMU_LOG_ITEMS = "in_asm,cpu,fpu,nochain"


class TraceError(Exception):
    pass


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def is_load(insn):
    return insn & 0x7F in (OPCODE_LOAD, OPCODE_LOAD_FP)


def trace_line(pc, insn, priv, va, value):
    return f"{pc:x} {insn:08x} {priv:x} {va:x} {value:x}\n"


def summary(name, lines):
    instructions = loads = user_loads = 0
    for line in lines:
        if line.startswith("#"):
            continue
        fields = line.split()
        instructions += 1
        if is_load(int(fields[1], 16)):
            loads += 1
            user_loads += fields[2] == "0"
    return f"{name}: {instructions} instructions, {loads} loads, {user_loads} user loads"


class Step:
    __slots__ = ("pc", "insn", "xregs", "fregs")

    def __init__(self, pc, insn):
        self.pc = pc
        self.insn = insn
        self.xregs = []
        self.fregs = []


def register(lines, number):
    if len(lines) != 8:
        raise TraceError("incomplete register dump in the log")
    fields = lines[number // 4].split()
    return int(fields[2 * (number % 4) + 1], 16)


def read_steps(stream):
    encodings = {}
    step = None
    for line in stream:
        if line.startswith("0x"):
            address, _, rest = line.partition(":")
            encodings[int(address, 16)] = int(rest.split()[0], 16)
        elif line.startswith(" pc "):
            if step is not None:
                yield step
            pc = int(line.split()[1], 16)
            if pc not in encodings:
                raise TraceError(f"no encoding logged for pc {pc:x}")
            step = Step(pc, encodings[pc])
        elif step is None:
            continue
        elif line.startswith(" x"):
            step.xregs.append(line)
        elif line.startswith(" f") and line[2].isdigit():
            step.fregs.append(line)
    if step is not None:
        yield step


def next_pc_ok(step, following):
    insn = step.insn
    opcode = insn & 0x7F
    if opcode == OPCODE_JALR:
        return True
    if opcode == OPCODE_JAL:
        offset = (((insn >> 31) & 1) << 20) | (((insn >> 12) & 0xFF) << 12) \
            | (((insn >> 20) & 1) << 11) | (((insn >> 21) & 0x3FF) << 1)
        return following.pc == (step.pc + sign_extend(offset, 21)) & MASK64
    if opcode == OPCODE_BRANCH:
        offset = (((insn >> 31) & 1) << 12) | (((insn >> 7) & 1) << 11) \
            | (((insn >> 25) & 0x3F) << 5) | (((insn >> 8) & 0xF) << 1)
        taken = (step.pc + sign_extend(offset, 13)) & MASK64
        return following.pc in (step.pc + 4, taken)
    return following.pc == step.pc + 4


def retire(step, following):
    insn = step.insn
    if insn & 3 != 3:
        raise TraceError(f"compressed instruction at pc {step.pc:x}")
    if following is not None and not next_pc_ok(step, following):
        raise TraceError(f"log skips from pc {step.pc:x} to {following.pc:x}")

    # user mode only under qemu-user
    priv = 0
    if not is_load(insn):
        return trace_line(step.pc, insn, priv, 0, 0)

    if following is None:
        raise TraceError(f"load at pc {step.pc:x} is the last logged instruction")
    rd = (insn >> 7) & 0x1F
    funct3 = (insn >> 12) & 7
    rs1 = (insn >> 15) & 0x1F
    va = (register(step.xregs, rs1) + sign_extend(insn >> 20, 12)) & MASK64
    if insn & 0x7F == OPCODE_LOAD:
        if funct3 not in INT_LOAD_FUNCT3:
            raise TraceError(f"unknown load funct3 {funct3} at pc {step.pc:x}")
        value = register(following.xregs, rd)
    else:
        if funct3 not in FP_LOAD_BITS:
            raise TraceError(f"unknown FP load funct3 {funct3} at pc {step.pc:x}")
        # flw results are NaN-boxed in the register; keep the loaded 32 bits only
        value = register(following.fregs, rd) & ((1 << FP_LOAD_BITS[funct3]) - 1)
    return trace_line(step.pc, insn, priv, va, value)


def convert(stream):
    lines = []
    previous = None
    for step in read_steps(stream):
        if previous is not None:
            lines.append(retire(previous, step))
        previous = step
    if previous is not None:
        lines.append(retire(previous, None))
    if not lines:
        raise TraceError("no instructions in the log")
    return lines


def run_qemu(qemu, elf):
    read_fd, write_fd = os.pipe()
    command = [qemu, "-one-insn-per-tb", "-d", QEMU_LOG_ITEMS, "-D", f"/dev/fd/{write_fd}", elf]
    process = subprocess.Popen(command, pass_fds=(write_fd,), stdin=subprocess.DEVNULL)
    os.close(write_fd)
    try:
        with os.fdopen(read_fd, "r", buffering=1 << 20) as stream:
            lines = convert(stream)
    finally:
        status = process.wait()
    if status != 0:
        raise TraceError(f"{elf} exited with status {status}")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Convert a qemu-riscv64 instruction log to a retire trace.")
    parser.add_argument("input", nargs="+", help="RV64 ELF to run, a qemu log with --log, or traces with --summary")
    parser.add_argument("-o", "--output")
    parser.add_argument("--name", help="trace name for the header (default: input file stem)")
    parser.add_argument("--log", action="store_true", help="read an existing qemu log instead of running the ELF")
    parser.add_argument("--summary", action="store_true", help="print the counts of existing traces")
    parser.add_argument("--qemu", default="qemu-riscv64")
    args = parser.parse_args()

    if args.summary:
        for path in args.input:
            with open(path) as trace:
                print(summary(os.path.splitext(os.path.basename(path))[0], trace))
        return
    if len(args.input) != 1 or not args.output:
        parser.error("conversion takes one input and --output")
    source_path = args.input[0]
    name = args.name or os.path.splitext(os.path.basename(source_path))[0]

    try:
        if args.log:
            with open(source_path) as stream:
                lines = convert(stream)
            source = f"log {os.path.basename(source_path)}"
        else:
            qemu = shutil.which(args.qemu)
            if qemu is None:
                raise TraceError(f"{args.qemu} not found (Debian package qemu-user)")
            version = subprocess.run([qemu, "--version"], capture_output=True, text=True, check=True)
            lines = run_qemu(qemu, source_path)
            source = f"{version.stdout.splitlines()[0]}, -one-insn-per-tb -d {QEMU_LOG_ITEMS}"
    except TraceError as error:
        sys.exit(f"qemu_trace: {name}: {error}")

    with open(args.output, "w") as out:
        out.write(f"# kernel {name}\n")
        out.write(f"# generator qemu_trace.py, {source}\n")
        out.write("# pc insn priv va value\n")
        out.writelines(lines)


if __name__ == "__main__":
    main()
