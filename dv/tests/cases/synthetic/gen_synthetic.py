#!/usr/bin/env python3
# ==============================================================================
# gen_synthetic.py
# Synthetic programs with their committed paths
# ==============================================================================

import argparse
import os
import sys

BASE = 0x80000000
MASK64 = (1 << 64) - 1

REGS = {f"x{i}": i for i in range(32)}
REGS.update({"zero": 0, "ra": 1, "sp": 2, "gp": 3, "tp": 4, "t0": 5, "t1": 6, "t2": 7,
             "s0": 8, "s1": 9, "a0": 10, "a1": 11, "a2": 12, "a3": 13, "a4": 14, "a5": 15,
             "a6": 16, "a7": 17, "s2": 18, "s3": 19, "s4": 20, "s5": 21, "s6": 22, "s7": 23,
             "s8": 24, "s9": 25, "s10": 26, "s11": 27, "t3": 28, "t4": 29, "t5": 30, "t6": 31})


# -----------------------------------------------------------------------------
# Assembler
# -----------------------------------------------------------------------------
class Asm:
    def __init__(self):
        self.items = []     # (kind, payload)
        self.labels = {}

    def label(self, name):
        self.items.append(("label", name))

    def align(self, n):
        self.items.append(("align", n))

    def org(self, address):
        self.items.append(("org", address))

    def word(self, value):
        self.items.append(("word", value))

    def dword(self, value):
        self.items.append(("dword", value))

    def cnop(self):
        self.items.append(("half", 0x0001))

    def __call__(self, op, *args):
        self.items.append(("insn", (op, args)))

    def assemble(self):
        # Pass 1: addresses
        pc = BASE
        for kind, payload in self.items:
            if kind == "label":
                self.labels[payload] = pc
            elif kind == "align":
                while pc % payload:
                    pc += 4
            elif kind == "org":
                assert payload >= pc and payload % 4 == pc % 4, (hex(payload), hex(pc))
                pc = payload
            elif kind == "word" or kind == "insn":
                pc += 4
            elif kind == "dword":
                pc += 8
            elif kind == "half":
                pc += 2
        # Pass 2: encode
        image = bytearray()
        pc = BASE
        for kind, payload in self.items:
            if kind == "align" or kind == "org":
                while pc % payload if kind == "align" else pc < payload:
                    image += enc_i(0x13, 0, 0, 0, 0).to_bytes(4, "little")
                    pc += 4
            elif kind == "word":
                image += (payload & 0xffffffff).to_bytes(4, "little")
                pc += 4
            elif kind == "dword":
                value = self.labels[payload] if isinstance(payload, str) else payload
                image += (value & MASK64).to_bytes(8, "little")
                pc += 8
            elif kind == "insn":
                image += self.encode(pc, *payload).to_bytes(4, "little")
                pc += 4
            elif kind == "half":
                image += payload.to_bytes(2, "little")
                pc += 2
        return bytes(image)

    def target(self, pc, arg):
        return self.labels[arg] - pc if isinstance(arg, str) else arg

    def encode(self, pc, op, args):
        r = lambda a: REGS[a]
        if op in ALU_I:
            rd, rs1, imm = args
            return enc_i(0x13, r(rd), ALU_I[op], r(rs1), imm)
        if op in SHIFT_I:
            rd, rs1, sh = args
            f7 = 0x10 if op == "srai" else 0
            return enc_i(0x13, r(rd), SHIFT_I[op], r(rs1), (f7 << 6) | sh)
        if op in ALU_R:
            rd, rs1, rs2 = args
            f3, f7 = ALU_R[op]
            return (f7 << 25) | (r(rs2) << 20) | (r(rs1) << 15) | (f3 << 12) | (r(rd) << 7) | 0x33
        if op in LOADS:
            rd, imm, rs1 = args
            return enc_i(0x03, r(rd), LOADS[op], r(rs1), imm)
        if op in STORES:
            rs2, imm, rs1 = args
            imm &= 0xfff
            return ((imm >> 5) << 25) | (r(rs2) << 20) | (r(rs1) << 15) | (STORES[op] << 12) | \
                   ((imm & 0x1f) << 7) | 0x23
        if op in BRANCHES:
            rs1, rs2, tgt = args
            off = self.target(pc, tgt)
            assert -4096 <= off < 4096 and off % 2 == 0, (op, off)
            o = off & 0x1fff
            return (((o >> 12) & 1) << 31) | (((o >> 5) & 0x3f) << 25) | (r(rs2) << 20) | \
                   (r(rs1) << 15) | (BRANCHES[op] << 12) | (((o >> 1) & 0xf) << 8) | \
                   (((o >> 11) & 1) << 7) | 0x63
        if op == "jal":
            rd, tgt = args
            off = self.target(pc, tgt) & 0x1fffff
            return (((off >> 20) & 1) << 31) | (((off >> 1) & 0x3ff) << 21) | \
                   (((off >> 11) & 1) << 20) | (((off >> 12) & 0xff) << 12) | (r(rd) << 7) | 0x6f
        if op == "jalr":
            rd, imm, rs1 = args
            return enc_i(0x67, r(rd), 0, r(rs1), imm)
        if op == "lui":
            rd, imm = args
            return ((imm & 0xfffff) << 12) | (r(rd) << 7) | 0x37
        if op == "auipc":
            rd, imm = args
            return ((imm & 0xfffff) << 12) | (r(rd) << 7) | 0x17
        raise ValueError(op)

    # Pseudo instructions
    def li(self, rd, value):
        hi = (value + 0x800) >> 12
        lo = value - (hi << 12)
        assert -(1 << 31) <= value < (1 << 31)
        if hi:
            self("lui", rd, hi & 0xfffff)
            self("addiw" if False else "addi", rd, rd, lo)
        else:
            self("addi", rd, "zero", lo)

    def la(self, rd, label):
        self.items.append(("la", (rd, label)))


ALU_I = {"addi": 0, "slti": 2, "sltiu": 3, "xori": 4, "ori": 6, "andi": 7}
SHIFT_I = {"slli": 1, "srli": 5, "srai": 5}
ALU_R = {"add": (0, 0), "sub": (0, 0x20), "xor": (4, 0), "or": (6, 0), "and": (7, 0),
         "sll": (1, 0), "srl": (5, 0), "slt": (2, 0), "sltu": (3, 0)}
LOADS = {"lb": 0, "lh": 1, "lw": 2, "ld": 3, "lbu": 4}
STORES = {"sb": 0, "sh": 1, "sw": 2, "sd": 3}
BRANCHES = {"beq": 0, "bne": 1, "blt": 4, "bge": 5, "bltu": 6, "bgeu": 7}


def enc_i(opcode, rd, f3, rs1, imm):
    return ((imm & 0xfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opcode


def expand_la(asm):
    # la becomes auipc and addi; label addresses are fixed in pass 1 by
    # counting two instructions
    items = []
    for kind, payload in asm.items:
        if kind == "la":
            rd, label = payload
            items.append(("la_hi", (rd, label)))
            items.append(("la_lo", (rd, label)))
        else:
            items.append((kind, payload))
    asm.items = items
    pc = BASE
    for kind, payload in asm.items:
        if kind == "label":
            asm.labels[payload] = pc
        elif kind == "align":
            while pc % payload:
                pc += 4
        elif kind == "org":
            assert payload >= pc and payload % 4 == pc % 4, (hex(payload), hex(pc))
            pc = payload
        elif kind in ("word", "insn", "la_hi", "la_lo"):
            pc += 4
        elif kind == "dword":
            pc += 8
        elif kind == "half":
            pc += 2
    final = []
    pc = BASE
    for kind, payload in asm.items:
        if kind == "la_hi":
            rd, label = payload
            off = asm.labels[label] - pc
            hi = (off + 0x800) >> 12
            final.append(("insn", ("auipc", (rd, hi & 0xfffff))))
            la_pc = pc
        elif kind == "la_lo":
            rd, label = payload
            off = asm.labels[label] - la_pc
            hi = (off + 0x800) >> 12
            final.append(("insn", ("addi", (rd, rd, off - (hi << 12)))))
        else:
            final.append((kind, payload))
        if kind == "label":
            pass
        elif kind == "align":
            while pc % payload:
                pc += 4
        elif kind == "org":
            assert payload >= pc and payload % 4 == pc % 4, (hex(payload), hex(pc))
            pc = payload
        elif kind in ("word", "insn", "la_hi", "la_lo"):
            pc += 4
        elif kind == "dword":
            pc += 8
        elif kind == "half":
            pc += 2
    asm.items = final


# -----------------------------------------------------------------------------
# Interpreter
# -----------------------------------------------------------------------------
def sext(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def run(image, tohost, limit):
    mem = bytearray(image)
    regs = [0] * 32
    pc = BASE
    trace = []

    def load(addr, n, signed):
        o = addr - BASE
        v = int.from_bytes(mem[o:o + n], "little")
        return sext(v, 8 * n) & MASK64 if signed else v

    def store(addr, n, v):
        o = addr - BASE
        mem[o:o + n] = (v & ((1 << (8 * n)) - 1)).to_bytes(n, "little")

    while len(trace) < limit:
        o = pc - BASE
        insn = int.from_bytes(mem[o:o + 4], "little")
        if insn & 3 != 3:
            # Only c.nop, used to place 4-byte instructions at odd halfwords
            if insn & 0xffff != 0x0001:
                raise RuntimeError(f"unsupported compressed instruction {insn & 0xffff:04x} at {pc:x}")
            trace.append((pc, 0x0001, 2))
            pc += 2
            continue
        trace.append((pc, insn, 4))
        opc = insn & 0x7f
        rd = (insn >> 7) & 31
        f3 = (insn >> 12) & 7
        rs1 = (insn >> 15) & 31
        rs2 = (insn >> 20) & 31
        a, b = regs[rs1], regs[rs2]
        imm_i = sext(insn >> 20, 12)
        nxt = pc + 4
        val = None
        if opc == 0x13:
            if f3 == 0:
                val = a + imm_i
            elif f3 == 4:
                val = a ^ (imm_i & MASK64)
            elif f3 == 6:
                val = a | (imm_i & MASK64)
            elif f3 == 7:
                val = a & (imm_i & MASK64)
            elif f3 == 1:
                val = a << (imm_i & 63)
            elif f3 == 5:
                val = (sext(a, 64) >> (imm_i & 63)) if (insn >> 30) & 1 else a >> (imm_i & 63)
            elif f3 == 2:
                val = int(sext(a, 64) < imm_i)
            elif f3 == 3:
                val = int(a < (imm_i & MASK64))
        elif opc == 0x33:
            f7 = insn >> 25
            val = {(0, 0): a + b, (0, 0x20): a - b, (4, 0): a ^ b, (6, 0): a | b, (7, 0): a & b,
                   (1, 0): a << (b & 63), (5, 0): a >> (b & 63), (2, 0): int(sext(a, 64) < sext(b, 64)),
                   (3, 0): int(a < b)}[(f3, f7)]
        elif opc == 0x37:
            val = sext(insn & 0xfffff000, 32)
        elif opc == 0x17:
            val = pc + sext(insn & 0xfffff000, 32)
        elif opc == 0x03:
            n = {0: 1, 1: 2, 2: 4, 3: 8, 4: 1}[f3]
            val = load((a + imm_i) & MASK64, n, f3 != 4)
        elif opc == 0x23:
            imm_s = sext(((insn >> 25) << 5) | ((insn >> 7) & 31), 12)
            addr = (a + imm_s) & MASK64
            store(addr, {0: 1, 1: 2, 2: 4, 3: 8}[f3], b)
            if addr == tohost:
                return trace
        elif opc == 0x63:
            imm_b = sext((((insn >> 31) & 1) << 12) | (((insn >> 7) & 1) << 11) |
                         (((insn >> 25) & 0x3f) << 5) | (((insn >> 8) & 0xf) << 1), 13)
            sa, sb = sext(a, 64), sext(b, 64)
            take = {0: a == b, 1: a != b, 4: sa < sb, 5: sa >= sb, 6: a < b, 7: a >= b}[f3]
            if take:
                nxt = pc + imm_b
        elif opc == 0x6f:
            imm_j = sext((((insn >> 31) & 1) << 20) | (((insn >> 12) & 0xff) << 12) |
                         (((insn >> 20) & 1) << 11) | (((insn >> 21) & 0x3ff) << 1), 21)
            val = pc + 4
            nxt = pc + imm_j
        elif opc == 0x67:
            val = pc + 4
            nxt = (a + imm_i) & ~1 & MASK64
        else:
            raise RuntimeError(f"unsupported instruction {insn:08x} at {pc:x}")
        if val is not None and rd:
            regs[rd] = val & MASK64
        pc = nxt & MASK64
    raise RuntimeError("instruction limit reached before the store to tohost")


# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------
def xorshift(a, reg, tmp):
    a("slli", tmp, reg, 13)
    a("xor", reg, reg, tmp)
    a("srli", tmp, reg, 7)
    a("xor", reg, reg, tmp)
    a("slli", tmp, reg, 17)
    a("xor", reg, reg, tmp)


def finish(a):
    a.la("t5", "tohost")
    a.li("t6", 1)
    a("sd", "t6", 0, "t5")
    a.label("halt")
    a("jal", "zero", "halt")
    a.align(64)
    a.label("tohost")
    a.dword(0)
    a.label("flag")
    a.dword(0)


def positional(outer):
    # One store before a 100-iteration loop; one branch inside the loop
    # (iteration 37) repeats the stored random bit.
    a = Asm()
    a.li("s0", 0x2545F491)
    a.li("s2", outer)
    a.la("t4", "flag")
    a.label("outer")
    xorshift(a, "s0", "t0")
    a("andi", "t0", "s0", 1)
    a("sb", "t0", 0, "t4")
    a("beq", "t0", "zero", "skip")
    a("addi", "s3", "s3", 1)
    a.label("skip")
    a("addi", "t1", "zero", 0)
    a.label("inner")
    a("addi", "t2", "zero", 37)
    a("bne", "t1", "t2", "next")
    a("lb", "t3", 0, "t4")
    a("beq", "t3", "zero", "next")
    a("addi", "s1", "s1", 1)
    a.label("next")
    a("addi", "t1", "t1", 1)
    a("addi", "t2", "zero", 100)
    a("blt", "t1", "t2", "inner")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "outer")
    finish(a)
    return a


def region(iterations):
    # Regions holding three and four conditional branches with mixed bias
    a = Asm()
    a.li("s0", 0x1D872B41)
    a.li("s2", iterations)
    a.label("top")
    xorshift(a, "s0", "t0")
    a("andi", "a0", "s0", 3)
    a("srli", "a2", "s0", 8)
    a("andi", "a2", "a2", 1)
    a("srli", "a3", "s0", 16)
    a("andi", "a3", "a3", 7)
    a("addi", "a4", "zero", 6)
    a.align(32)
    a.label("r3")
    a("beq", "a0", "zero", "r3a")
    a("addi", "a1", "a1", 1)
    a.label("r3a")
    a("bne", "a2", "zero", "r3b")
    a("addi", "a1", "a1", 2)
    a.label("r3b")
    a("blt", "a3", "a4", "r3c")
    a("addi", "a1", "a1", 3)
    a.label("r3c")
    a("addi", "a5", "a5", 1)
    a("addi", "a6", "a6", 1)
    a.align(32)
    a.label("r4")
    a("bne", "a0", "zero", "r4a")
    a.label("r4a")
    a("beq", "a2", "zero", "r4b")
    a.label("r4b")
    a("bge", "a3", "a4", "r4c")
    a.label("r4c")
    a("andi", "t1", "s2", 1)
    a("bne", "t1", "zero", "r4d")
    a("addi", "a1", "a1", 5)
    a.label("r4d")
    a("jal", "ra", "leaf")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    a("jal", "zero", "done")
    a.label("leaf")
    a("addi", "a7", "a7", 1)
    a("jalr", "zero", 0, "ra")
    a.label("done")
    finish(a)
    return a


def dispatch(steps):
    # Bytecode loop dispatching through a handler table by an indirect jump;
    # every 64 steps the table is rotated so each opcode gets a new target.
    a = Asm()
    a.li("s0", 0x6C8E9CF5)
    a.li("s2", steps)
    a.la("s4", "table")
    a.la("s5", "code")
    a("addi", "s6", "zero", 0)      # bytecode index
    a.label("dispatch")
    a("add", "t0", "s5", "s6")
    a("lbu", "t1", 0, "t0")
    a("slli", "t1", "t1", 3)
    a("add", "t1", "s4", "t1")
    a("ld", "t2", 0, "t1")
    a("jalr", "zero", 0, "t2")
    for n in range(4):
        a.label(f"h{n}")
        a("addi", "a1", "a1", n + 1)
        if n == 2:
            a("jal", "ra", "helper")
        a("jal", "zero", "back")
    a.label("helper")
    a("addi", "a2", "a2", 1)
    a("jalr", "zero", 0, "ra")
    a.label("back")
    a("addi", "s6", "s6", 1)
    a("andi", "s6", "s6", 15)
    a("addi", "s2", "s2", -1)
    a("andi", "t3", "s2", 63)
    a("bne", "t3", "zero", "norot")
    # Rotate the table by one entry
    a("ld", "t4", 0, "s4")
    a("ld", "t5", 8, "s4")
    a("sd", "t5", 0, "s4")
    a("ld", "t5", 16, "s4")
    a("sd", "t5", 8, "s4")
    a("ld", "t5", 24, "s4")
    a("sd", "t5", 16, "s4")
    a("sd", "t4", 24, "s4")
    a.label("norot")
    a("bne", "s2", "zero", "dispatch")
    finish(a)
    a.align(64)
    a.label("table")
    for n in range(4):
        a.dword(f"h{n}")
    a.label("code")
    program = [0, 1, 2, 1, 3, 0, 2, 2, 1, 0, 3, 3, 1, 2, 0, 1]
    for i in range(0, 16, 4):
        a.word(program[i] | (program[i + 1] << 8) | (program[i + 2] << 16) | (program[i + 3] << 24))
    return a


def cross(iterations):
    # Regions A, B and C each end in a 4-byte instruction at halfword 15: a
    # random taken branch from A to C, a plain add from B and the loop branch
    # from C. One c.nop at the start of A and one after the loop set the
    # halfword parity.
    a = Asm()
    a.li("s0", 0x2B6E41D3)
    a.li("s2", iterations)
    a.label("top")
    xorshift(a, "s0", "t0")
    a("andi", "a0", "s0", 1)
    a.align(32)
    a.cnop()
    for i in range(7):
        a("addi", "a1", "a1", i + 1)
    a("beq", "a0", "zero", "cross_c")
    for i in range(7):
        a("addi", "a2", "a2", i + 1)
    a("addi", "a3", "a3", 1)
    a.label("cross_c")
    for i in range(6):
        a("addi", "a4", "a4", i + 1)
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    a.cnop()
    finish(a)
    return a


def status_turn(copies, trips):
    # Loops whose inner branch is taken in every trip but one, so its status
    # turns NON_BIASED while later trips, predicted with the old status, are
    # still held. The not-taken trip comes after the loop is learnt, when the
    # FTQ holds many trips. Each loop is entered at the inner branch's
    # fall-through, so the BTB already knows the block that the redirect of
    # the not-taken trip restarts at, and the trips after it are predicted
    # right.
    a = Asm()
    a.li("s2", trips)
    a.li("s3", trips // 2)
    for n in range(copies):
        a("addi", "t1", "zero", 0)
        a("jal", "zero", f"turn{n}_fall")
        a.align(32)
        a.label(f"turn{n}")
        a("addi", "t1", "t1", 1)
        a("bne", "t1", "s3", f"turn{n}_skip")
        a.label(f"turn{n}_fall")
        a("addi", "a1", "a1", 1)
        a.label(f"turn{n}_skip")
        a("blt", "t1", "s2", f"turn{n}")
    finish(a)
    return a


def wrong_path(iterations):
    # Two random branches in one region: the second is reached by the
    # prediction whenever the first is predicted not taken
    a = Asm()
    a.li("s0", 0x4F1B9A27)
    a.li("s2", iterations)
    a.label("top")
    xorshift(a, "s0", "t0")
    a("andi", "a0", "s0", 1)
    a("srli", "a2", "s0", 5)
    a("andi", "a2", "a2", 1)
    a.align(32)
    a.label("pair")
    a("bne", "a0", "zero", "pair_far")
    a("addi", "a1", "a1", 1)
    a("bne", "a2", "zero", "pair_near")
    a("addi", "a3", "a3", 1)
    a.label("pair_near")
    a("addi", "a4", "a4", 1)
    a("jal", "zero", "pair_join")
    a.align(32)
    a.label("pair_far")
    a("addi", "a5", "a5", 1)
    a.label("pair_join")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    finish(a)
    return a


def swept_indirect(iterations):
    # Every block of the 1 KiB at BASE + 1 MiB has an indirect tag hash of
    # zero in shared mode (pc bit 20 set, bits 19:11 clear). An indirect
    # jump there, reached over random branches, reads swept entries at many
    # path indices right after the sweep.
    a = Asm()
    a.li("s0", 0x7A3D1E59)
    a.li("s2", iterations)
    a.la("t0", "zone")
    a("jalr", "zero", 0, "t0")
    a.align(0x100000)
    a.label("zone")
    a.la("s4", "handlers")
    a.label("top")
    xorshift(a, "s0", "t0")
    a("andi", "a0", "s0", 3)
    a("srli", "a2", "s0", 7)
    a("andi", "a2", "a2", 1)
    a("srli", "a3", "s0", 11)
    a("andi", "a3", "a3", 1)
    a("beq", "a2", "zero", "path_a")
    a("addi", "a4", "a4", 1)
    a.label("path_a")
    a("beq", "a3", "zero", "path_b")
    a("addi", "a4", "a4", 2)
    a.label("path_b")
    a("slli", "t1", "a0", 5)
    a("add", "t1", "s4", "t1")
    a("jalr", "zero", 0, "t1")
    a.align(32)
    a.label("handlers")
    for n in range(4):
        a("addi", "a5", "a5", n + 1)
        a("jal", "zero", "back")
        a.align(32)
    a.label("back")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    finish(a)
    return a


def btb_ways(iterations):
    # Five blocks in BTB set 0x100 (P[8:0]^P[17:9] of the block PC), four
    # every iteration and the fifth every fourth one, so the set stays full
    # and the LFSR picks the way of each allocation. The loop then leaves
    # through an indirect jump to a zone 1.5 MiB up and comes back through
    # another, both beyond the near range of a slot 1 target.
    a = Asm()
    a.li("s2", iterations)
    a.label("top")
    a("jal", "zero", "way0")
    a.label("ways_done")
    a.la("t1", "far_zone")
    a("jalr", "zero", 0, "t1")
    a.label("far_back")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    finish(a)
    for n in range(5):
        j = 16 * (n + 1)
        a.org(BASE + (j << 10) + ((j ^ 0x100) << 1))
        a.label(f"way{n}")
        a("addi", "a1", "a1", n + 1)
        if n < 3:
            a("jal", "zero", f"way{n + 1}")
        elif n == 3:
            a("andi", "t0", "s2", 3)
            a("beq", "t0", "zero", "way3_on")
            a("jal", "zero", "ways_done")
            a.label("way3_on")
            a("jal", "zero", "way4")
        else:
            a("jal", "zero", "ways_done")
    a.org(BASE + 0x180000)
    a.label("far_zone")
    a("addi", "a2", "a2", 1)
    a.la("t1", "far_back")
    a("jalr", "zero", 0, "t1")
    return a


def deep_call(iterations, depth):
    # A recursion deeper than the return stack, so pushes wrap its pointer
    a = Asm()
    a.li("s2", iterations)
    a.la("sp", "stack_top")
    a.label("top")
    a("addi", "a0", "zero", depth)
    a("jal", "ra", "recurse")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    finish(a)
    a.align(32)
    a.label("recurse")
    a("addi", "sp", "sp", -16)
    a("sd", "ra", 0, "sp")
    a("addi", "a0", "a0", -1)
    a("beq", "a0", "zero", "recurse_end")
    a("jal", "ra", "recurse")
    a.label("recurse_end")
    a("ld", "ra", 0, "sp")
    a("addi", "sp", "sp", 16)
    a("jalr", "zero", 0, "ra")
    a.align(64)
    for _ in range(2 * depth + 8):
        a.dword(0)
    a.label("stack_top")
    return a


# -----------------------------------------------------------------------------
# Pair programs
# -----------------------------------------------------------------------------
def straight(regions, passes):
    # Straight-line code over many regions, so every pair is a sequential
    # pair of two blocks
    a = Asm()
    a.li("s2", passes)
    a.align(64)
    a.label("body")
    for i in range(8 * regions):
        a("addi", f"a{i % 6}", f"a{i % 6}", 1)
    a("addi", "s2", "s2", -1)
    a("beq", "s2", "zero", "body_done")
    a("jal", "zero", "body")
    a.label("body_done")
    finish(a)
    return a


def two_block_loop(inner, outer, same_half):
    # Blocks X and Y both end taken: X jumps to Y and Y branches back to X.
    # X lies in the lower half of its 64-byte line. Y lies in the upper half,
    # or with same_half in the lower half of a later line.
    a = Asm()
    a.li("s3", outer)
    a.label("outer")
    a.li("s2", inner)
    a("jal", "zero", "loop_x")
    a.align(64)
    a.label("loop_x")
    a("addi", "a1", "a1", 1)
    a("addi", "a2", "a2", 2)
    a("jal", "zero", "loop_y")
    a.align(64)
    if not same_half:
        for _ in range(8):
            a("addi", "zero", "zero", 0)
    a.label("loop_y")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "loop_x")
    a("addi", "s3", "s3", -1)
    a("bne", "s3", "zero", "outer")
    finish(a)
    return a


def same_target(iterations):
    # Same target: block A holds two random branches to one target T, so a P3
    # override that changes only slot 0 keeps A's next PC. K ends with a
    # jump to A, and T lies in the other half, so the L0 pairs A with T.
    a = Asm()
    a.li("s0", 0x35C1A9E7)
    a.li("s2", iterations)
    a.label("top")
    xorshift(a, "s0", "t0")
    a("andi", "a0", "s0", 1)
    a("srli", "a2", "s0", 9)
    a("andi", "a2", "a2", 1)
    a("jal", "zero", "same_a")
    a.align(64)
    a.label("same_a")
    a("beq", "a0", "zero", "same_t")
    a("addi", "a1", "a1", 1)
    a("bne", "a2", "zero", "same_t")
    a("addi", "a3", "a3", 1)
    a("jal", "zero", "same_join")
    a.align(64)
    for _ in range(8):
        a("addi", "zero", "zero", 0)
    a.label("same_t")
    a("addi", "a4", "a4", 1)
    a.label("same_join")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    finish(a)
    return a


def correlated(iterations):
    # Correlated halves: an older random branch in K sets x. A ends in a random bltu
    # whose taken block T and fall-through block F both lie in the other
    # half, so either can be B of a pair with A. T's branch is taken when x
    # is clear and F's when x is set.
    a = Asm()
    a.li("s0", 0x6E2F1B73)
    a.li("s2", iterations)
    a.label("top")
    xorshift(a, "s0", "t0")
    a("andi", "a0", "s0", 1)
    a("srli", "a3", "s0", 13)
    a("andi", "a3", "a3", 7)
    a("addi", "a4", "zero", 4)
    a("jal", "zero", "corr_k")
    a.align(64)
    a.label("corr_k")
    a("beq", "a0", "zero", "corr_kx")
    a("addi", "a1", "a1", 1)
    a.label("corr_kx")
    a("jal", "zero", "corr_a")
    a.align(64)
    a.label("corr_a")
    for i in range(7):
        a("addi", "a5", "a5", i + 1)
    a("bltu", "a3", "a4", "corr_t")
    a.label("corr_f")
    a("bne", "a0", "zero", "corr_fx")
    a("addi", "a6", "a6", 1)
    a.label("corr_fx")
    a("jal", "zero", "corr_join")
    a.align(64)
    for _ in range(8):
        a("addi", "zero", "zero", 0)
    a.label("corr_t")
    a("beq", "a0", "zero", "corr_tx")
    a("addi", "a7", "a7", 1)
    a.label("corr_tx")
    a.label("corr_join")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    finish(a)
    return a


def loop_alias(inner, outer):
    # Loop branches of A and B whose slot PCs share a loop set and tag. The
    # set is Q[3:0]^Q[7:4] of the slot PC Q and the tag comes from bits
    # above the 512-byte line, so a slot at offset o of the line's region r
    # aliases one at offset o^r^r' of region r'. Two slots of one block
    # never alias, as their offsets differ.
    #
    # Line 1: A in region 0 falls through to B in region 1, and B's slots
    # sit at A's offsets plus one (B0 on A0, B1 on A1). Line 2: A in region
    # 0 ends in a taken X1 to B in region 5, with B's offsets flipped by 5
    # (B0 on A1, B1 on A0). Each conditional branch is taken or not taken
    # in one trip of the inner loop only, or is its back edge.
    a = Asm()
    a.li("s3", outer)
    a.li("t4", inner)
    a.li("t5", 5)
    a.li("t6", inner - 7)
    a.li("s4", inner - 3)
    a.label("outer")
    a("addi", "t1", "zero", 0)
    a("jal", "zero", "alias_a")

    a.align(512)
    a.label("alias_a")
    a("addi", "t1", "t1", 1)
    a("beq", "t1", "t5", "alias_a_x0")
    a("addi", "a1", "a1", 1)
    a.label("alias_a_x0")
    a("beq", "t1", "t6", "alias_a_x1")
    a("addi", "a2", "a2", 1)
    a.label("alias_a_x1")
    for n in range(3):
        a("addi", "a3", "a3", n + 1)
    a.label("alias_b")
    a("addi", "a5", "a5", 1)
    a.cnop()
    a("beq", "t1", "s4", "alias_b_y0")
    a("addi", "a6", "a6", 1)
    a.label("alias_b_y0")
    a("blt", "t1", "t4", "alias_a")
    a("addi", "t1", "zero", 0)
    a("jal", "zero", "cross_a")
    a.cnop()

    a.align(512)
    a.label("cross_a")
    a("addi", "t1", "t1", 1)
    a("beq", "t1", "t5", "cross_a_x0")
    a("addi", "a1", "a1", 1)
    a.label("cross_a_x0")
    a("bne", "t1", "t6", "cross_b")
    a("addi", "a2", "a2", 1)
    a("jal", "zero", "cross_b")
    for _ in range(34):
        a("addi", "zero", "zero", 0)
    a.label("cross_b")
    a("addi", "a3", "a3", 1)
    a.cnop()
    a("beq", "t1", "s4", "cross_b_y0")
    a("addi", "a4", "a4", 1)
    a.label("cross_b_y0")
    a("blt", "t1", "t4", "cross_a")
    a("addi", "s3", "s3", -1)
    a("bne", "s3", "zero", "outer")
    a.cnop()
    finish(a)
    return a


def sc_xor_flat(iterations):
    # As the older form of sc_xor, with X and Y the last instructions of
    # their regions and taken to the next region, so that both directions
    # reach the same slots and the path history never shows them
    a = Asm()
    a.li("s0", 0x3B9F1C27)
    a.li("s2", iterations)
    a.label("top")
    xorshift(a, "s0", "t0")
    a("andi", "a0", "s0", 1)
    a("srli", "a1", "s0", 9)
    a("andi", "a1", "a1", 1)
    a("jal", "zero", "xor_pre")
    a.align(64)
    a.label("xor_pre")
    a("addi", "a6", "a6", 1)
    a("jal", "zero", "xor_a")
    a.align(64)
    a.label("xor_a")
    for _ in range(7):
        a("addi", "zero", "zero", 0)
    a("bne", "a0", "zero", "xor_y")
    a.label("xor_y")
    for _ in range(7):
        a("addi", "zero", "zero", 0)
    a("bne", "a1", "zero", "xor_f")
    a.label("xor_f")
    a("xor", "a2", "a0", "a1")
    a("jal", "zero", "xor_b")
    a.align(32)
    a.label("xor_b")
    a.label("xor_z")
    a("bne", "a2", "zero", "xor_zt")
    a("addi", "a5", "a5", 1)
    a.label("xor_zt")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    finish(a)
    return a


def sc_xor(iterations, pair):
    # Branch xor_z is taken when the newest outcomes of two random branches
    # differ, which no weighted sum of outcomes predicts. In the older form
    # X and Y each end a block of the pair before the one that holds Z, and
    # a filler block keeps Y out of Z's pair. In the pair form Y and X are
    # slots 0 and 1 of A and Z lies in B, so X runs only when Y falls
    # through and Z takes X's newest outcome from a register.
    a = Asm()
    a.li("s0", 0x3B9F1C27)
    a.li("s2", iterations)
    a.label("top")
    xorshift(a, "s0", "t0")
    a("andi", "a0", "s0", 1)
    a("srli", "a1", "s0", 9)
    a("andi", "a1", "a1", 1)
    a("jal", "zero", "xor_pre")

    # Same half as the first block after it, so that block starts a pair
    a.align(64)
    a.label("xor_pre")
    a("addi", "a6", "a6", 1)
    a("jal", "zero", "xor_a")
    a.align(64)
    if not pair:
        a.label("xor_a")
        a("bne", "a0", "zero", "xor_y")
        a("jal", "zero", "xor_y")
        a.align(32)
        a.label("xor_y")
        a("bne", "a1", "zero", "xor_f")
        a("jal", "zero", "xor_f")
        a.align(64)
        a.label("xor_f")
        a("xor", "a2", "a0", "a1")
        a("jal", "zero", "xor_b")
    else:
        a.label("xor_a")
        a("bne", "a1", "zero", "xor_b")
        a("addi", "s5", "a0", 0)
        a("bne", "a0", "zero", "xor_b")
        for _ in range(5):
            a("addi", "zero", "zero", 0)
    a.align(32)
    a.label("xor_b")
    if pair:
        a("xor", "a2", "a1", "s5")
    a.label("xor_z")
    a("bne", "a2", "zero", "xor_zt")
    a("addi", "a5", "a5", 1)
    a.label("xor_zt")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    finish(a)
    return a


def sc_noise(iterations):
    # Branch noise_br is taken with probability 205/256 whatever the history
    a = Asm()
    a.li("s0", 0x5E3A91D3)
    a.li("s2", iterations)
    a.li("s3", 205)
    a.label("top")
    xorshift(a, "s0", "t0")
    a("srli", "a0", "s0", 5)
    a("andi", "a0", "a0", 255)
    a("jal", "zero", "noise_blk")
    a.align(64)
    a.label("noise_blk")
    a("addi", "a6", "a6", 1)
    a.label("noise_br")
    a("bltu", "a0", "s3", "noise_t")
    a("addi", "a5", "a5", 1)
    a.label("noise_t")
    a("addi", "s2", "s2", -1)
    a("bne", "s2", "zero", "top")
    finish(a)
    return a


PROGRAMS = {
    "syn_positional": lambda: positional(300),
    "syn_region": lambda: region(6000),
    "syn_dispatch": lambda: dispatch(8000),
    "syn_cross": lambda: cross(1500),
    "syn_status_turn": lambda: status_turn(96, 100),
    "syn_wrong_path": lambda: wrong_path(3000),
    "syn_swept_ind": lambda: swept_indirect(3000),
    "syn_btb_ways": lambda: btb_ways(3000),
    "syn_deep_call": lambda: deep_call(300, 40),
    "syn_straight": lambda: straight(256, 60),
    "syn_pair_loop": lambda: two_block_loop(400, 60, False),
    "syn_half_loop": lambda: two_block_loop(400, 60, True),
    "syn_same_target": lambda: same_target(6000),
    "syn_correlated": lambda: correlated(6000),
    "syn_loop_alias": lambda: loop_alias(24, 150),
    "syn_sc_xor_older": lambda: sc_xor(5000, False),
    "syn_sc_xor_pair": lambda: sc_xor(5000, True),
    "syn_sc_xor_flat": lambda: sc_xor_flat(5000),
    "syn_sc_noise": lambda: sc_noise(8000),
}


def write(name, out):
    a = PROGRAMS[name]()
    expand_la(a)
    image = a.assemble()
    trace = run(image, a.labels["tohost"], 2_000_000)
    stem = os.path.join(out, name)
    with open(stem + ".bin", "wb") as f:
        f.write(image)
    with open(stem + ".base", "w") as f:
        f.write(f"{BASE:x}\n")
    with open(stem + ".trace", "w") as f:
        for pc, insn, length in trace:
            f.write(f"{pc:x} {insn:0{2 * length}x} {length}\n")
    with open(stem + ".labels", "w") as f:
        for label, pc in sorted(a.labels.items(), key=lambda x: x[1]):
            f.write(f"{label} {pc:x}\n")
    return len(trace)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--out", required=True, help="output folder")
    parser.add_argument("names", nargs="*", help="programs (default: all)")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.names or sorted(PROGRAMS):
        if name not in PROGRAMS:
            sys.exit(f"unknown program {name}")
        n = write(name, args.out)
        print(f"{name}: {n} instructions")


if __name__ == "__main__":
    main()
