#!/usr/bin/env python3
import argparse
import random
import sys

from qemu_trace import MASK64, sign_extend, trace_line

ZERO, RA, SP, GP, TP, T0, T1, T2, S0, S1 = range(10)
A0, A1, A2, A3, A4, A5, A6, A7 = range(10, 18)
S2, S3, S4, S5, S6, S7, S8, S9, S10, S11 = range(18, 28)
T3, T4, T5, T6 = range(28, 32)

PRIV_USER = 0
PRIV_SUPERVISOR = 1
PRIV_MACHINE = 3

USER_TEXT = 0x10000
KERNEL_TEXT = 0xFFFFFFFF80201000
MACHINE_TEXT = 0x80000000

LOADS = {
    "lb": (0, 1, True),
    "lh": (1, 2, True),
    "lw": (2, 4, True),
    "ld": (3, 8, False),
    "lbu": (4, 1, False),
    "lhu": (5, 2, False),
    "lwu": (6, 4, False),
}

OP_IMM = {"addi": 0, "slli": 1, "xori": 4, "srli": 5, "srai": 5, "ori": 6, "andi": 7}
OP = {"add": (0, 0), "sub": (0, 0x20), "xor": (4, 0), "or": (6, 0), "and": (7, 0), "mul": (0, 1)}
BRANCHES = {"beq": 0, "bne": 1, "blt": 4, "bge": 5, "bltu": 6, "bgeu": 7}


def signed64(value):
    return sign_extend(value, 64)


def i_type(opcode, funct3, rd, rs1, imm):
    return ((imm & 0xFFF) << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode


def r_type(opcode, funct3, funct7, rd, rs1, rs2):
    return (funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | opcode


def s_type(funct3, rs1, rs2, imm):
    return (((imm >> 5) & 0x7F) << 25) | (rs2 << 20) | (rs1 << 15) | (funct3 << 12) \
        | ((imm & 0x1F) << 7) | 0x23


def b_type(funct3, rs1, rs2, offset):
    return (((offset >> 12) & 1) << 31) | (((offset >> 5) & 0x3F) << 25) | (rs2 << 20) \
        | (rs1 << 15) | (funct3 << 12) | (((offset >> 1) & 0xF) << 8) \
        | (((offset >> 11) & 1) << 7) | 0x63


def j_type(rd, offset):
    return (((offset >> 20) & 1) << 31) | (((offset >> 1) & 0x3FF) << 21) \
        | (((offset >> 11) & 1) << 20) | (((offset >> 12) & 0xFF) << 12) | (rd << 7) | 0x6F


class Program:
    def __init__(self, seed, pc=USER_TEXT):
        self.random = random.Random(seed)
        self.x = [0] * 32
        self.memory = {}
        self.pc = pc
        self.priv = PRIV_USER
        self.lines = []

    # memory image
    def poke(self, address, value):
        self.memory[address & ~7] = value & MASK64

    def garbage(self):
        pick = self.random.random()
        if pick < 0.5:
            return self.random.getrandbits(64)
        if pick < 0.65:
            return self.random.getrandbits(47) & ~7
        if pick < 0.75:
            return 0xFFFF800000000000 | self.random.getrandbits(47)
        if pick < 0.85:
            return self.random.randrange(4096)
        if pick < 0.95:
            return 0x800000000000 + self.random.randrange(-256, 256)
        return 0

    def word(self, address):
        if address not in self.memory:
            self.memory[address] = self.garbage()
        return self.memory[address]

    def read(self, va, size):
        value = 0
        for offset in range(size):
            byte_address = (va + offset) & MASK64
            byte = (self.word(byte_address & ~7) >> (8 * (byte_address & 7))) & 0xFF
            value |= byte << (8 * offset)
        return value

    # instructions
    def emit(self, insn, va=0, value=0):
        self.lines.append(trace_line(self.pc, insn, self.priv, va, value))
        self.pc = (self.pc + 4) & MASK64

    def write(self, rd, value):
        if rd:
            self.x[rd] = value & MASK64

    def load(self, name, rd, rs1, imm):
        funct3, size, signed = LOADS[name]
        va = (self.x[rs1] + imm) & MASK64
        value = self.read(va, size)
        if signed:
            value = sign_extend(value, 8 * size) & MASK64
        if rd == ZERO:
            value = 0
        self.write(rd, value)
        self.emit(i_type(0x03, funct3, rd, rs1, imm), va, value)

    def store(self, rs2, rs1, imm):
        self.poke((self.x[rs1] + imm) & MASK64, self.x[rs2])
        self.emit(s_type(3, rs1, rs2, imm))

    def op_imm(self, name, rd, rs1, imm):
        source = self.x[rs1]
        if name == "addi":
            result = source + imm
        elif name == "slli":
            result = source << imm
        elif name == "srli":
            result = source >> imm
        elif name == "srai":
            result = signed64(source) >> imm
        elif name == "xori":
            result = source ^ (imm & MASK64)
        elif name == "ori":
            result = source | (imm & MASK64)
        else:
            result = source & (imm & MASK64)
        encoded = imm | 0x400 if name == "srai" else imm
        self.write(rd, result)
        self.emit(i_type(0x13, OP_IMM[name], rd, rs1, encoded))

    def addiw(self, rd, rs1, imm):
        self.write(rd, sign_extend(self.x[rs1] + imm, 32))
        self.emit(i_type(0x1B, 0, rd, rs1, imm))

    def op(self, name, rd, rs1, rs2):
        left, right = self.x[rs1], self.x[rs2]
        result = {
            "add": left + right,
            "sub": left - right,
            "xor": left ^ right,
            "or": left | right,
            "and": left & right,
            "mul": left * right,
        }[name]
        funct3, funct7 = OP[name]
        self.write(rd, result)
        self.emit(r_type(0x33, funct3, funct7, rd, rs1, rs2))

    def lui(self, rd, upper):
        self.write(rd, sign_extend(upper << 12, 32))
        self.emit(((upper & 0xFFFFF) << 12) | (rd << 7) | 0x37)

    def li(self, rd, value):
        value = signed64(value & MASK64)
        if -2048 <= value < 2048:
            self.op_imm("addi", rd, ZERO, value)
        elif -(1 << 31) <= value < (1 << 31):
            low = sign_extend(value, 12)
            self.lui(rd, ((value - low) >> 12) & 0xFFFFF)
            if low:
                self.addiw(rd, rd, low)
        else:
            low = sign_extend(value, 12)
            self.li(rd, (value - low) >> 12)
            self.op_imm("slli", rd, rd, 12)
            if low:
                self.op_imm("addi", rd, rd, low)

    def branch(self, name, rs1, rs2, target):
        left, right = self.x[rs1], self.x[rs2]
        taken = {
            "beq": left == right,
            "bne": left != right,
            "blt": signed64(left) < signed64(right),
            "bge": signed64(left) >= signed64(right),
            "bltu": left < right,
            "bgeu": left >= right,
        }[name]
        pc = self.pc
        self.emit(b_type(BRANCHES[name], rs1, rs2, (target - pc) & 0x1FFF))
        if taken:
            self.pc = target
        return taken

    def jump(self, target):
        pc = self.pc
        self.emit(j_type(ZERO, (target - pc) & 0x1FFFFF))
        self.pc = target

    def goto(self, target):
        if self.pc != target:
            self.jump(target)

    def trap(self, handler, priv, instruction=True):
        # an interrupt retires no instruction of its own, an ecall does
        return_pc = self.pc
        if instruction:
            self.emit(0x00000073)
            return_pc = self.pc
        self.pc = handler
        self.priv = priv
        return return_pc

    def trap_return(self, return_pc):
        self.emit(0x30200073 if self.priv == PRIV_MACHINE else 0x10200073)
        self.pc = return_pc
        self.priv = PRIV_USER


def build_list(program, slots, count, value_bits=40):
    nodes = slots[:count]
    del slots[:count]
    for node, following in zip(nodes, nodes[1:] + [0]):
        program.poke(node, following)
        program.poke(node + 8, program.random.getrandbits(value_bits))
    return nodes


def node_slots(program, base, count, size=16):
    slots = [base + size * i for i in range(count)]
    program.random.shuffle(slots)
    return slots


def walk(program, top, count_register=None):
    # a0 holds the node, loop ends on a null next or when the counter runs out
    while True:
        program.goto(top)
        program.load("ld", A1, A0, 8)
        program.op("add", S3, S3, A1)
        program.load("ld", A0, A0, 0)
        if count_register is None:
            if not program.branch("bne", A0, ZERO, top):
                return
        else:
            program.op_imm("addi", count_register, count_register, -1)
            if not program.branch("bne", count_register, ZERO, top):
                return


def rand_values(program):
    iterations = 8000
    array = 0x300000
    table = 0x500000
    for offset in range(0, 16 * iterations, 8):
        program.poke(array + offset, program.garbage())

    program.li(S0, array)
    program.li(S1, table)
    program.li(S2, array + 16 * iterations)
    top = program.pc
    deref = top + 7 * 4
    index = deref + 3 * 4
    step = index + 5 * 4
    while True:
        program.goto(top)
        program.load("ld", A1, S0, 0)
        program.load("ld", A2, S0, 8)
        program.op_imm("andi", T0, A1, 3)
        if not program.branch("beq", T0, ZERO, deref):
            program.op_imm("addi", T1, T0, -1)
            if program.branch("beq", T1, ZERO, index):
                program.op_imm("slli", A4, A2, 3)
                program.op("add", A4, A4, S1)
                program.load("ld", A5, A4, 0)
                program.load("lw", A6, A5, 4)
                program.op("add", S3, S3, A6)
            else:
                program.jump(step)
        else:
            program.load("ld", A3, A1, 16)
            program.op("xor", S3, S3, A3)
            program.jump(step)
        program.goto(step)
        program.op_imm("addi", S0, S0, 16)
        if not program.branch("bne", S0, S2, top):
            break


def null_lists(program):
    lists = 500
    heads = 0xF00000
    slots = node_slots(program, 0x1000000, 13000)
    for number in range(lists):
        length = program.random.choice([0, 1, 2]) if number % 10 == 0 else program.random.randrange(3, 25)
        nodes = build_list(program, slots, length)
        program.poke(heads + 8 * number, nodes[0] if nodes else 0)

    outer = USER_TEXT + 0x40
    inner = outer + 2 * 4
    empty = inner + 4 * 4
    for _ in range(2):
        program.goto(USER_TEXT)
        program.li(S1, heads)
        program.li(S2, heads + 8 * lists)
        while True:
            program.goto(outer)
            program.load("ld", A0, S1, 0)
            if not program.branch("beq", A0, ZERO, empty):
                walk(program, inner)
            program.goto(empty)
            program.op_imm("addi", S1, S1, 8)
            if not program.branch("bne", S1, S2, outer):
                break


def cyclic_lists(program):
    slots = node_slots(program, 0x2000000, 4096)
    starts = []
    for length in (1, 2, 3, 64, 1500):
        nodes = build_list(program, slots, length)
        program.poke(nodes[-1], nodes[0])
        starts.append(nodes[0])

    for start in starts:
        program.goto(USER_TEXT)
        program.li(A0, start)
        program.li(T0, 2500)
        walk(program, USER_TEXT + 0x40, T0)


def tagged_walk(program, head, top):
    program.li(A0, head)
    while True:
        program.goto(top)
        program.load("ld", A1, A0, 8)
        program.op("add", S3, S3, A1)
        program.load("ld", A2, A0, 0)
        program.op_imm("slli", A0, A2, 16)
        program.op_imm("srli", A0, A0, 16)
        if not program.branch("bne", A0, ZERO, top):
            return


def sentinel_walk(program, head, sentinel, top):
    program.li(A0, head)
    program.li(S5, sentinel)
    while True:
        program.goto(top)
        program.load("ld", A1, A0, 8)
        program.op("add", S3, S3, A1)
        program.load("ld", A0, A0, 0)
        if not program.branch("bne", A0, S5, top):
            return


def noncanonical(program):
    slots = node_slots(program, 0x3000000, 8192)

    # tagged pointers, one tag for the whole list, then a random tag per node
    for fixed_tag in (True, False):
        nodes = build_list(program, slots, 1500)
        tag = 0x5A5A
        for node, following in zip(nodes, nodes[1:] + [0]):
            if not fixed_tag:
                tag = program.random.getrandbits(16)
            program.poke(node, (tag << 48) | following)
        for _ in range(2):
            program.goto(USER_TEXT)
            tagged_walk(program, nodes[0], USER_TEXT + 0x40)

    # lists that end on a non-canonical or kernel sentinel instead of null
    for sentinel in (0x8000000000000000, 0x7FFFFFFFFFFFFFFF, 0xDEAD000000000000, 0xFFFFFFFFFFFFFFF0):
        for _ in range(25):
            nodes = build_list(program, slots, 16)
            program.poke(nodes[-1], sentinel)
            program.goto(USER_TEXT + 0x100)
            sentinel_walk(program, nodes[0], sentinel, USER_TEXT + 0x180)

    # a cycle that fills the last user page
    top_page = node_slots(program, 0x7FFFFFFFF000, 256)
    nodes = build_list(program, top_page, 256)
    program.poke(nodes[-1], nodes[0])
    program.goto(USER_TEXT + 0x200)
    program.li(A0, nodes[0])
    program.li(T0, 256 * 8)
    walk(program, USER_TEXT + 0x240, T0)


def index_wrap(program):
    # 64-bit indices with a bounds check, table misaligned by 4 so one element in 512 spans a page
    count = 8000
    indices = 0x600000
    table = 0x800FFC
    bound = 4096
    for number in range(count):
        if number < 400 or program.random.random() < 0.7:
            value = program.random.randrange(bound)
        else:
            value = program.random.choice([
                (1 << 40) + program.random.getrandbits(20),
                (1 << 61) + program.random.randrange(bound),
                MASK64,
                1 << 44,
                ((1 << 47) - table) // 8 + program.random.randrange(-4, 4),
                program.random.getrandbits(64),
            ])
        program.poke(indices + 8 * number, value)

    program.li(S0, indices)
    program.li(S1, table)
    program.li(S2, indices + 8 * count)
    program.li(S4, bound)
    top = program.pc
    skip = top + 7 * 4
    while True:
        program.goto(top)
        program.load("ld", A1, S0, 0)
        program.op_imm("addi", S0, S0, 8)
        if not program.branch("bgeu", A1, S4, skip):
            program.op_imm("slli", A2, A1, 3)
            program.op("add", A2, A2, S1)
            program.load("ld", A3, A2, 0)
            program.op("add", S3, S3, A3)
        program.goto(skip)
        if not program.branch("bne", S0, S2, top):
            break

    # signed 32-bit indices around a page boundary, so negative ones cross into the page below
    count = 6000
    indices = 0x700000
    table = 0x902000
    for number in range(count):
        program.poke(indices + 4 * number, 0)
    for number in range(count):
        value = program.random.randrange(-1024, 1024) & 0xFFFFFFFF
        address = indices + 4 * number
        program.poke(address, program.word(address & ~7) | (value << (8 * (address & 4))))

    program.goto(USER_TEXT + 0x400)
    program.li(S0, indices)
    program.li(S1, table)
    program.li(S2, indices + 4 * count)
    top = program.pc
    while True:
        program.goto(top)
        program.load("lw", A1, S0, 0)
        program.op_imm("slli", A2, A1, 2)
        program.op("add", A2, A2, S1)
        program.load("lw", A3, A2, 0)
        program.op("add", S3, S3, A3)
        program.op_imm("addi", S0, S0, 4)
        if not program.branch("bne", S0, S2, top):
            break


def supervisor(program):
    slots = node_slots(program, 0x4000000, 4096)
    nodes = build_list(program, slots, 4096)
    program.poke(nodes[-1], nodes[0])
    kernel_table = 0xFFFFFFC000100000
    user_buffer = 0x5000000
    for entry in range(256):
        program.poke(kernel_table + 32 * entry + 8, user_buffer + 64 * entry)
        program.poke(kernel_table + 32 * entry + 16, kernel_table + 32 * ((entry * 7) % 256))

    program.li(A0, nodes[0])
    loop = USER_TEXT + 0x40
    for outer in range(1000):
        program.goto(loop - 4)
        program.op_imm("addi", T0, ZERO, 8)
        walk(program, loop, T0)

        # syscall that reads user memory and returns a user pointer from a kernel table
        return_pc = program.trap(KERNEL_TEXT, PRIV_SUPERVISOR)
        program.li(S10, kernel_table)
        program.load("ld", T1, A0, 0)
        program.load("ld", T3, T1, 8)
        program.op_imm("andi", T2, A1, 255)
        program.op_imm("slli", T2, T2, 5)
        program.op("add", T2, T2, S10)
        program.load("ld", A2, T2, 8)
        program.load("ld", T4, T2, 16)
        program.load("ld", T4, T4, 16)
        program.trap_return(return_pc)

        program.load("ld", A3, A2, 0)
        program.op("add", S3, S3, A3)

        # timer interrupt in machine mode every 16 syscalls
        if outer % 16 == 15:
            return_pc = program.trap(MACHINE_TEXT, PRIV_MACHINE, instruction=False)
            program.li(T5, 0x2004000)
            program.load("ld", T6, T5, 0)
            program.op_imm("addi", T6, T6, 1000)
            program.store(T6, T5, 0)
            program.trap_return(return_pc)


TRACES = {
    "rand_values": (rand_values, 101),
    "null_lists": (null_lists, 102),
    "cyclic_lists": (cyclic_lists, 103),
    "noncanonical": (noncanonical, 104),
    "index_wrap": (index_wrap, 105),
    "supervisor": (supervisor, 106),
}


def main():
    parser = argparse.ArgumentParser(description="Write a synthetic retire trace.")
    parser.add_argument("name", choices=sorted(TRACES))
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    generate, seed = TRACES[args.name]
    program = Program(seed)
    generate(program)
    if not program.lines:
        sys.exit(f"synth_trace: {args.name}: empty trace")

    with open(args.output, "w") as out:
        out.write(f"# kernel {args.name}\n")
        out.write(f"# generator synth_trace.py, seed {seed}\n")
        out.write("# pc insn priv va value\n")
        out.writelines(program.lines)


if __name__ == "__main__":
    main()
