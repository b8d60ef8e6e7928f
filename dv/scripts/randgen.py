#!/usr/bin/env python3
"""Seeded random RV64 test program for the commit check against the reference model."""

import argparse
import random
import sys

# x0 zero, x1 ra (calls), x2 sp, x3 gp, x4 tp (memory window), x31 loop count
FREE = [f"x{n}" for n in range(5, 31)]
WINDOW_BYTES = 4096

ALU_RR = (
    "add sub sll srl sra slt sltu xor or and addw subw sllw srlw sraw "
    "mul mulh mulhsu mulhu mulw "
    "sh1add sh2add sh3add add.uw sh1add.uw sh2add.uw sh3add.uw "
    "andn orn xnor max maxu min minu rol rolw ror rorw"
).split()
ALU_RI = "addi slti sltiu xori ori andi addiw".split()
SHIFT_I = {"slli": 63, "srli": 63, "srai": 63, "slli.uw": 63, "rori": 63,
           "slliw": 31, "srliw": 31, "sraiw": 31, "roriw": 31}
ALU_R1 = "clz clzw ctz ctzw cpop cpopw sext.b sext.h zext.h orc.b rev8".split()
DIVIDES = "div divu rem remu divw divuw remw remuw".split()
BRANCHES = "beq bne blt bge bltu bgeu".split()
LOADS = {"lb": 1, "lbu": 1, "lh": 2, "lhu": 2, "lw": 4, "lwu": 4, "ld": 8}
STORES = {"sb": 1, "sh": 2, "sw": 4, "sd": 8}
AMOS = "amoadd amoswap amoand amoor amoxor amomax amomin amomaxu amominu".split()

FP_REGS = [f"f{n}" for n in range(32)]
FP_BINARY = "fadd fsub fmul fdiv fmin fmax fsgnj fsgnjn fsgnjx".split()
FP_FUSED = "fmadd fmsub fnmadd fnmsub".split()
FP_COMPARE = "feq flt fle".split()
ROUNDING = "rne rtz rdn rup rmm dyn".split()
FP_SPECIAL = [
    0x0000000000000000, 0x8000000000000000, 0x3ff0000000000000, 0xbff8000000000000,
    0x7ff0000000000000, 0xfff0000000000000, 0x7ff8000000000000, 0x7ff4000000000000,
    0x0000000000000001, 0x000fffffffffffff, 0x0010000000000000, 0x7fefffffffffffff,
    0xffffffff3f800000, 0xffffffff7f800000, 0xffffffff00000001, 0xffffffff7fc00000,
]


class Generator:
    def __init__(self, seed, use_fp, misaligned, blocks, rounds=0):
        self.rng = random.Random(seed)
        self.use_fp = use_fp
        self.misaligned = misaligned
        self.blocks = blocks
        self.rounds = rounds
        # the recovery mode keeps its xorshift state in x29 and counts rounds in x30
        self.free = [r for r in FREE if r not in ("x29", "x30")] if rounds else FREE
        self.lines = []
        self.label = 0
        self.leaves = 0

    def emit(self, text):
        self.lines.append("  " + text)

    def new_label(self):
        self.label += 1
        return f".Lr{self.label}"

    def place(self, label):
        self.lines.append(f"{label}:")

    def reg(self, exclude=()):
        return self.rng.choice([r for r in self.free if r not in exclude])

    def source(self):
        return self.rng.choice(["x0", "x1"] + self.free) if self.rng.random() < 0.1 else self.reg()

    def immediate(self):
        return self.rng.choice([0, 1, -1, 2047, -2048, self.rng.randint(-2048, 2047)])

    def constant(self):
        kind = self.rng.randrange(6)
        if kind == 0:
            return self.rng.choice([0, 1, -1, 1 << 63, (1 << 63) - 1, 1 << 31, (1 << 31) - 1])
        if kind == 1:
            return self.rng.randint(-100, 100)
        if kind == 2:
            return self.rng.getrandbits(32)
        return self.rng.getrandbits(64)

    def signed64(self, value):
        value &= (1 << 64) - 1
        return value - (1 << 64) if value >> 63 else value

    # one straight-line instruction that writes none of the protected registers
    def alu(self, protect=(), chain=None):
        rd = self.reg(protect)
        rs1 = chain if chain else self.source()
        kind = self.rng.randrange(100)
        if kind < 40:
            self.emit(f"{self.rng.choice(ALU_RR)} {rd}, {rs1}, {self.source()}")
        elif kind < 60:
            self.emit(f"{self.rng.choice(ALU_RI)} {rd}, {rs1}, {self.immediate()}")
        elif kind < 72:
            op = self.rng.choice(list(SHIFT_I))
            self.emit(f"{op} {rd}, {rs1}, {self.rng.randint(0, SHIFT_I[op])}")
        elif kind < 82:
            self.emit(f"{self.rng.choice(ALU_R1)} {rd}, {rs1}")
        elif kind < 87:
            self.emit(f"lui {rd}, {self.rng.randint(0, 0xfffff)}")
        elif kind < 90:
            self.emit(f"auipc {rd}, {self.rng.randint(0, 0xfffff)}")
        elif kind < 94:
            # zero idioms
            self.emit(self.rng.choice([f"li {rd}, 0", f"xor {rd}, {rs1}, {rs1}",
                                       f"sub {rd}, {rs1}, {rs1}", f"add {rd}, x0, x0"]))
        else:
            self.emit(f"li {rd}, {self.signed64(self.constant())}")
        return rd

    def straight(self, count, protect=()):
        for _ in range(count):
            self.alu(protect)

    def chain(self, protect=()):
        rd = self.reg(protect)
        for _ in range(self.rng.randint(6, 20)):
            rd = self.alu(protect, chain=rd)

    # pairs that decode may fuse
    def fusion(self, protect=()):
        rd = self.reg(protect)
        kind = self.rng.randrange(4)
        if kind == 0:
            self.emit(f"lui {rd}, {self.rng.randint(0, 0xfffff)}")
            self.emit(f"addi {rd}, {rd}, {self.immediate()}")
        elif kind == 1:
            self.emit(f"slli {rd}, {self.source()}, {self.rng.randint(1, 3)}")
            self.emit(f"add {rd}, {rd}, {self.source()}")
        elif kind == 2:
            self.emit(f"li {rd}, {self.signed64(self.constant())}")
        else:
            skip = self.new_label()
            op = self.rng.choice(["slt", "sltu"])
            self.emit(f"{op} {rd}, {self.source()}, {self.source()}")
            self.emit(f"{self.rng.choice(['beqz', 'bnez'])} {rd}, {skip}")
            self.straight(self.rng.randint(1, 3), protect)
            self.place(skip)

    def divide(self, protect=()):
        op = self.rng.choice(DIVIDES)
        word = op.endswith("w")

        def operand():
            kind = self.rng.randrange(6)
            if kind == 0:
                return 0
            if kind == 1:
                return -1
            if kind == 2:
                if word:
                    return self.rng.choice([-(1 << 31), 0x1234567880000000])
                return -(1 << 63)
            if kind == 3:
                return self.rng.randint(-9, 9)
            return self.signed64(self.rng.getrandbits(64))

        if self.rng.random() < 0.2:
            self.emit(f"{op} {self.reg(protect)}, {self.source()}, {self.source()}")
            return
        rs1 = self.reg(protect)
        rs2 = self.reg(protect + (rs1,))
        self.emit(f"li {rs1}, {operand()}")
        self.emit(f"li {rs2}, {operand()}")
        self.emit(f"{op} {self.reg(protect)}, {rs1}, {rs2}")

    # an address inside the window, as register and offset
    def address(self, size, protect):
        misalign = self.misaligned and self.rng.random() < 0.3
        if self.rng.random() < 0.5:
            offset = self.rng.randrange(-2048, 2048 - 8)
            if not misalign:
                offset &= ~(size - 1)
            return "tp", offset
        temp = self.reg(protect)
        mask = 0x7ff if misalign else 0x7ff & ~(size - 1)
        self.emit(f"andi {temp}, {self.reg()}, {mask}")
        self.emit(f"add {temp}, {temp}, tp")
        offset = -self.rng.randrange(8, 2048)
        if not misalign:
            offset &= ~(size - 1)
        return temp, offset

    def memory(self, protect=()):
        kind = self.rng.randrange(100)
        if kind < 40:
            op = self.rng.choice(list(LOADS))
            base, offset = self.address(LOADS[op], protect)
            self.emit(f"{op} {self.reg(protect)}, {offset}({base})")
        elif kind < 75:
            op = self.rng.choice(list(STORES))
            base, offset = self.address(STORES[op], protect)
            self.emit(f"{op} {self.source()}, {offset}({base})")
        elif kind < 85:
            # store then load of overlapping bytes
            store = self.rng.choice(list(STORES))
            load = self.rng.choice(list(LOADS))
            size = max(STORES[store], LOADS[load])
            base, offset = self.address(size, protect)
            self.emit(f"{store} {self.source()}, {offset}({base})")
            if base != "tp":
                protect = protect + (base,)
            self.straight(self.rng.randint(0, 2), protect)
            self.emit(f"{load} {self.reg(protect)}, {offset}({base})")
        elif kind < 93:
            width = self.rng.choice(["w", "d"])
            temp = self.reg(protect)
            mask = 0x7fc if width == "w" else 0x7f8
            self.emit(f"andi {temp}, {self.reg()}, {mask}")
            self.emit(f"add {temp}, {temp}, tp")
            order = self.rng.choice(["", ".aq", ".rl", ".aqrl"])
            op = self.rng.choice(AMOS)
            self.emit(f"{op}.{width}{order} {self.reg(protect + (temp,))}, {self.source()}, ({temp})")
        elif self.use_fp:
            if self.rng.random() < 0.5:
                op, size = self.rng.choice([("flw", 4), ("fld", 8)])
                base, offset = self.address(size, protect)
                self.emit(f"{op} {self.rng.choice(FP_REGS)}, {offset}({base})")
            else:
                op, size = self.rng.choice([("fsw", 4), ("fsd", 8)])
                base, offset = self.address(size, protect)
                self.emit(f"{op} {self.rng.choice(FP_REGS)}, {offset}({base})")
        else:
            self.emit(self.rng.choice(["fence", "fence rw, rw", "fence.tso", "fence r, r"]))

    def floating(self, protect=()):
        f = lambda: self.rng.choice(FP_REGS)
        fmt = self.rng.choice(["s", "d"])
        rm = self.rng.choice(ROUNDING)
        kind = self.rng.randrange(100)
        if kind < 30:
            op = self.rng.choice(FP_BINARY)
            suffix = f", {rm}" if op in ("fadd", "fsub", "fmul", "fdiv") else ""
            self.emit(f"{op}.{fmt} {f()}, {f()}, {f()}{suffix}")
        elif kind < 45:
            self.emit(f"{self.rng.choice(FP_FUSED)}.{fmt} {f()}, {f()}, {f()}, {f()}, {rm}")
        elif kind < 50:
            self.emit(f"fsqrt.{fmt} {f()}, {f()}, {rm}")
        elif kind < 60:
            self.emit(f"{self.rng.choice(FP_COMPARE)}.{fmt} {self.reg(protect)}, {f()}, {f()}")
        elif kind < 65:
            self.emit(f"fclass.{fmt} {self.reg(protect)}, {f()}")
        elif kind < 75:
            integer = self.rng.choice(["w", "wu", "l", "lu"])
            self.emit(f"fcvt.{integer}.{fmt} {self.reg(protect)}, {f()}, {rm}")
        elif kind < 82:
            integer = self.rng.choice(["w", "wu", "l", "lu"])
            exact = fmt == "d" and integer in ("w", "wu")
            suffix = "" if exact else f", {rm}"
            self.emit(f"fcvt.{fmt}.{integer} {f()}, {self.source()}{suffix}")
        elif kind < 86:
            self.emit(self.rng.choice([f"fcvt.s.d {f()}, {f()}, {rm}", f"fcvt.d.s {f()}, {f()}"]))
        elif kind < 93:
            self.emit(self.rng.choice([f"fmv.x.d {self.reg(protect)}, {f()}",
                                       f"fmv.x.w {self.reg(protect)}, {f()}",
                                       f"fmv.d.x {f()}, {self.source()}",
                                       f"fmv.w.x {f()}, {self.source()}"]))
        elif kind < 96:
            self.emit(f"csrwi frm, {self.rng.randint(0, 4)}")
        else:
            self.emit(self.rng.choice([f"frflags {self.reg(protect)}", f"fsflags {self.source()}",
                                       f"frcsr {self.reg(protect)}"]))

    def forward_branch(self, protect=()):
        skip = self.new_label()
        if self.rng.random() < 0.3:
            self.emit(f"{self.rng.choice(['beqz', 'bnez', 'bltz', 'bgez'])} {self.source()}, {skip}")
        else:
            self.emit(f"{self.rng.choice(BRANCHES)} {self.source()}, {self.source()}, {skip}")
        self.body(self.rng.randint(1, 5), protect, nested=False)
        self.place(skip)

    def jump(self, protect=()):
        kind = self.rng.randrange(3)
        if kind == 0:
            skip = self.new_label()
            self.emit(f"j {skip}")
            self.straight(self.rng.randint(1, 3), protect)
            self.place(skip)
        else:
            leaf = self.rng.randrange(4)
            self.leaves = max(self.leaves, leaf + 1)
            if kind == 1:
                self.emit(f"call .Lleaf{leaf}")
            else:
                temp = self.reg(protect)
                self.emit(f"la {temp}, .Lleaf{leaf}")
                self.emit(f"jalr {temp}")

    def body(self, count, protect, nested):
        for _ in range(count):
            kind = self.rng.randrange(100)
            if kind < 30:
                self.straight(self.rng.randint(1, 4), protect)
            elif kind < 50:
                for _ in range(self.rng.randint(1, 3)):
                    self.memory(protect)
            elif kind < 57:
                self.divide(protect)
            elif kind < 65:
                self.fusion(protect)
            elif kind < 75 and self.use_fp:
                self.floating(protect)
            elif kind < 85 and nested:
                self.forward_branch(protect)
            else:
                self.chain(protect)

    # a counted loop; x31 is never written elsewhere
    def loop(self):
        top = self.new_label()
        self.emit(f"li x31, {self.rng.randint(2, 12)}")
        self.place(top)
        self.body(self.rng.randint(2, 6), (), nested=True)
        self.emit("addi x31, x31, -1")
        self.emit(f"bnez x31, {top}")

    # data-dependent branches on a xorshift register
    def branchy(self):
        state = self.reg()
        temp = self.reg((state,))
        protect = (state, temp)
        top = self.new_label()
        self.emit(f"li {state}, {self.signed64(self.rng.getrandbits(64) | 1)}")
        self.emit(f"li x31, {self.rng.randint(16, 40)}")
        self.place(top)
        for shift, op in ((13, "slli"), (7, "srli"), (17, "slli")):
            self.emit(f"{op} {temp}, {state}, {shift}")
            self.emit(f"xor {state}, {state}, {temp}")
        for bit in self.rng.sample(range(0, 11), self.rng.randint(3, 6)):
            skip = self.new_label()
            self.emit(f"andi {temp}, {state}, {1 << bit}")
            self.emit(f"{self.rng.choice(['beqz', 'bnez'])} {temp}, {skip}")
            self.straight(self.rng.randint(1, 2), protect)
            self.place(skip)
        self.emit("addi x31, x31, -1")
        self.emit(f"bnez x31, {top}")

    # a short branch on a fresh xorshift bit that resolves early or late, with
    # its shadow's results read right after the join
    def recovery(self, state, depth=0):
        temp = self.reg((state,))
        protect = (state, temp)
        if depth == 0:
            for shift, op in ((13, "slli"), (7, "srli"), (17, "slli")):
                self.emit(f"{op} {temp}, {state}, {shift}")
                self.emit(f"xor {state}, {state}, {temp}")
        bit = 1 << self.rng.randrange(11)
        kind = self.rng.randrange(100)
        if kind < 40:
            self.emit(f"andi {temp}, {state}, {bit}")
        elif kind < 70:
            self.emit(f"andi {temp}, {state}, 0x7f8")
            self.emit(f"add {temp}, {temp}, tp")
            self.emit(f"ld {temp}, -2048({temp})")
            self.emit(f"andi {temp}, {temp}, {bit}")
        elif kind < 85:
            self.emit(f"mul {temp}, {state}, {self.source()}")
            self.emit(f"srli {temp}, {temp}, {self.rng.randint(40, 63)}")
            self.emit(f"andi {temp}, {temp}, 1")
        else:
            self.emit(f"{self.rng.choice(['divu', 'remu', 'divuw'])} {temp}, {state}, {self.source()}")
            self.emit(f"andi {temp}, {temp}, {bit}")

        skip = self.new_label()
        self.emit(f"{self.rng.choice(['beqz', 'bnez'])} {temp}, {skip}")
        written = []
        for _ in range(self.rng.randint(1, 4)):
            kind = self.rng.randrange(100)
            if kind < 55:
                written.append(self.alu(protect, chain=written[-1] if written and kind < 25 else None))
            elif kind < 75:
                self.memory(protect)
            elif kind < 85 and depth < 2:
                self.recovery(state, depth + 1)
            elif kind < 92:
                rd = self.reg(protect)
                self.emit(f"mul {rd}, {self.source()}, {self.source()}")
                written.append(rd)
            else:
                self.jump(protect)
        self.place(skip)
        for rd in written[-2:]:
            self.emit(f"add {self.reg(protect)}, {rd}, {self.source()}")
        if self.rng.random() < 0.3:
            base, offset = self.address(8, protect)
            self.emit(f"ld {self.reg(protect + (base,))}, {offset}({base})")

    # the same body every round, with new data
    def recovery_program(self):
        state = "x29"
        self.emit(f"li {state}, {self.signed64(self.rng.getrandbits(64) | 1)}")
        self.emit(f"li x30, {self.rounds}")
        top = self.new_label()
        done = self.new_label()
        self.place(top)
        for _ in range(self.blocks):
            kind = self.rng.randrange(100)
            if kind < 75:
                self.recovery(state)
            elif kind < 90:
                self.body(1, (state,), nested=True)
            else:
                self.forward_branch((state,))
        self.emit("addi x30, x30, -1")
        self.emit(f"beqz x30, {done}")
        self.emit(f"j {top}")
        self.place(done)

    def program(self):
        out = ['#include "dgf_test.h"', "", "  .text", "  .globl main", "main:"]
        self.lines = []
        self.emit("la tp, rand_window + 2048")
        if self.use_fp:
            for i, r in enumerate(FP_REGS):
                value = FP_SPECIAL[i] if i < len(FP_SPECIAL) else self.rng.getrandbits(64)
                self.emit(f"li x5, {self.signed64(value)}")
                self.emit(f"fmv.d.x {r}, x5")
            self.emit(f"csrwi frm, {self.rng.randint(0, 4)}")
        for r in self.free:
            self.emit(f"li {r}, {self.signed64(self.constant())}")

        if self.rounds:
            self.recovery_program()
        else:
            for _ in range(self.blocks):
                kind = self.rng.randrange(100)
                if kind < 50:
                    self.body(1, (), nested=True)
                elif kind < 65:
                    self.loop()
                elif kind < 75:
                    self.branchy()
                elif kind < 85:
                    self.jump()
                else:
                    self.forward_branch()

        self.emit("li a0, 0")
        self.emit("j dgf_exit")

        # leaf functions leave ra alone
        for leaf in range(max(self.leaves, 1)):
            self.place(f".Lleaf{leaf}")
            self.straight(self.rng.randint(1, 6), ("x1",))
            self.emit("ret")

        out += self.lines
        out += ["", "  .data", "  .align 12", "rand_window:"]
        for _ in range(WINDOW_BYTES // 8):
            out.append(f"  .dword 0x{self.rng.getrandbits(64):016x}")
        return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--fp", action="store_true", help="add F and D instructions")
    parser.add_argument("--misaligned", action="store_true",
                        help="allow misaligned loads and stores (Spike traps them)")
    parser.add_argument("--blocks", type=int, default=300)
    parser.add_argument("--recovery", type=int, default=0, metavar="ROUNDS",
                        help="repeat a body dense in short data-dependent branches ROUNDS times")
    parser.add_argument("-o", "--output", default="-")
    args = parser.parse_args()

    text = Generator(args.seed, args.fp, args.misaligned, args.blocks, args.recovery).program()
    if args.output == "-":
        sys.stdout.write(text)
    else:
        with open(args.output, "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
