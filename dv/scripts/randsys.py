#!/usr/bin/env python3
"""Seeded random RV64 program that mixes privileged operations into the random blocks."""

import argparse
import sys

from randgen import FREE, Generator

MSTATUS_MIE = 0x8
MSTATUS_MPP = 0x1800
MSTATUS_MPRV = 0x20000
MSTATUS_SUM = 0x40000
MSTATUS_MXR = 0x80000

DEVICE_INT_CTRL = 0x10000010
DEVICE_MTIMECMP = 0x10000018
DEVICE_MTIME = 0x10000020

PTE_V, PTE_R, PTE_W, PTE_X, PTE_U, PTE_A, PTE_D = 0x1, 0x2, 0x4, 0x8, 0x10, 0x40, 0x80
LEAF_RWX = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D

# window pages at 1 GiB: (physical page label, flags); None is unmapped
WINDOW = 0x40000000
WINDOW_PAGES = [
    ("sys_page_a", PTE_V | PTE_R | PTE_W | PTE_A | PTE_D),
    ("sys_page_a", PTE_V | PTE_R | PTE_A),
    ("sys_page_a", PTE_V | PTE_X | PTE_A),
    ("sys_page_b", PTE_V | PTE_U | PTE_R | PTE_W | PTE_A | PTE_D),
    None,
    ("sys_page_c", PTE_V | PTE_R | PTE_W),
    ("sys_page_c", PTE_V | PTE_R | PTE_W | PTE_A),
    ("sys_slot", PTE_V | PTE_R | PTE_X | PTE_A),
    None,
    ("sys_straddle", PTE_V | PTE_R | PTE_X | PTE_A),
    None,
]
PAGE_TOGGLE = 0
PAGE_FAULT = 4
PAGE_AD = 5
PAGE_SLOT = 7
PAGE_NO_CODE = 8
PAGE_STRADDLE = 9

STRADDLE_PAGES = 6
SLOT_WORDS = 8

# interrupts the vector handles: timer by mtimecmp, the others by their enable bit
MIE_ALL = 0xAAA

# jalr x0, 0(ra), the last word of every slot
SLOT_RETURN = 0x00008067


def addi_word(rd, rs1, imm):
    return ((imm & 0xFFF) << 20) | (rs1 << 15) | (rd << 7) | 0x13


def xori_word(rd, rs1, imm):
    return ((imm & 0xFFF) << 20) | (rs1 << 15) | (4 << 12) | (rd << 7) | 0x13


class SystemGenerator(Generator):
    def __init__(self, seed, blocks, sv48):
        super().__init__(seed, True, False, blocks)
        # x29 holds the xorshift state of the shadow branches, x30 the call depth
        self.free = [r for r in FREE if r not in ("x29", "x30")]
        self.sv48 = sv48
        self.mode = "M"
        self.sites = []
        # exceptions from S-mode that go to the S-mode vector; ecall from S never does
        self.delegated = [cause for cause in (2, 3, 4, 6, 12, 13, 15) if self.rng.random() < 0.5]
        self.software_to_s = self.rng.random() < 0.5

    # shadow branches
    def advance(self, temp):
        for shift, op in ((13, "slli"), (7, "srli"), (17, "slli")):
            self.emit(f"{op} {temp}, x29, {shift}")
            self.emit(f"xor x29, x29, {temp}")

    def coin(self, temp):
        bit = 1 << self.rng.randrange(11)
        kind = self.rng.randrange(100)
        if kind < 50:
            self.emit(f"andi {temp}, x29, {bit}")
        elif kind < 80:
            self.emit(f"andi {temp}, x29, 0x7f8")
            self.emit(f"add {temp}, {temp}, tp")
            self.emit(f"ld {temp}, -2048({temp})")
            self.emit(f"andi {temp}, {temp}, {bit}")
        else:
            self.emit(f"divu {temp}, x29, {self.source()}")
            self.emit(f"andi {temp}, {temp}, {bit}")

    def shadow(self):
        temp = self.reg()
        self.advance(temp)
        self.coin(temp)
        skip = self.new_label()
        self.emit(f"{self.rng.choice(['beqz', 'bnez'])} {temp}, {skip}")
        for _ in range(self.rng.randint(1, 3)):
            self.trap_op((temp,))
        self.place(skip)
        self.emit(f"add {self.reg()}, {self.reg()}, {self.source()}")

    # one operation that traps, or is a fence or translation change, on either path
    def trap_op(self, protect=()):
        kind = self.rng.randrange(100)
        temp = self.reg(protect)
        if kind < 12:
            illegal = ["unimp", "c.unimp", ".word 0xffffffff"]
            if self.mode == "S":
                illegal += [f"csrr {temp}, mhartid", "mret", "csrw mstatus, x0"]
            else:
                illegal += ["csrw cycle, x0"]
            self.emit(self.rng.choice(illegal))
        elif kind < 20:
            self.emit(self.rng.choice(["ebreak", "c.ebreak"]))
        elif kind < 26 and self.mode == "M":
            self.emit("ecall")
        elif kind < 40 and self.mode == "S":
            self.window_access(protect)
        elif kind < 50:
            page = self.rng.choice([PAGE_NO_CODE, PAGE_STRADDLE, PAGE_FAULT])
            offset = self.site_offset if page == PAGE_STRADDLE else self.rng.randrange(0, 4096, 2)
            self.emit(f"li {temp}, {WINDOW + page * 4096 + offset}")
            self.emit(f"jalr {temp}")
        elif kind < 56:
            self.emit("fence.i")
        elif kind < 62:
            self.emit(self.rng.choice(["sfence.vma", f"sfence.vma {self.source()}"]))
        elif kind < 70:
            # misaligned atomics and an LR of the window
            self.emit(f"addi {temp}, tp, {self.rng.choice([1, 2, 4, 6])}")
            self.emit(self.rng.choice([f"lr.d {self.reg(protect)}, ({temp})",
                                       f"amoadd.d {self.reg(protect)}, {self.source()}, ({temp})",
                                       f"sc.w {self.reg(protect)}, {self.source()}, ({temp})"]))
        elif kind < 78:
            self.emit(f"csrr {self.reg(protect)}, {self.rng.choice(['cycle', 'instret', 'time'])}")
        elif kind < 86:
            self.emit(f"fsflags {self.source()}")
            self.emit(f"fdiv.d f{self.rng.randrange(32)}, f{self.rng.randrange(32)}, "
                      f"f{self.rng.randrange(32)}")
            self.emit(f"frflags {self.reg(protect)}")
        else:
            self.memory(protect)

    # window pages
    def window_access(self, protect=()):
        temp = self.reg(protect)
        page = self.rng.randrange(len(WINDOW_PAGES))
        kind = self.rng.randrange(100)
        if kind < 45:
            op, size = self.rng.choice([("ld", 8), ("lw", 4), ("lbu", 1), ("lh", 2)])
        elif kind < 85:
            op, size = self.rng.choice([("sd", 8), ("sw", 4), ("sb", 1)])
        else:
            op, size = self.rng.choice([("amoadd.d", 8), ("amoswap.w", 4), ("lr.d", 8)])
        offset = self.rng.randrange(0, 2048, 8)
        self.emit(f"li {temp}, {WINDOW + page * 4096 + offset}")
        if op.startswith("lr"):
            self.emit(f"{op} {self.reg(protect + (temp,))}, ({temp})")
        elif op.startswith("amo"):
            self.emit(f"{op} {self.reg(protect + (temp,))}, {self.source()}, ({temp})")
        elif op.startswith("s"):
            self.emit(f"{op} {self.source()}, {self.rng.randrange(0, 64, size)}({temp})")
        else:
            self.emit(f"{op} {self.reg(protect + (temp,))}, {self.rng.randrange(0, 64, size)}({temp})")

    def mprv_section(self):
        temp = self.reg()
        self.emit(f"li {temp}, {MSTATUS_MPP}")
        self.emit(f"csrc mstatus, {temp}")
        self.emit(f"li {temp}, {0x800 | MSTATUS_MPRV}")
        self.emit(f"csrs mstatus, {temp}")
        for _ in range(self.rng.randint(1, 4)):
            self.window_access()
        self.emit(f"li {temp}, {MSTATUS_MPRV}")
        self.emit(f"csrc mstatus, {temp}")

    # translation and protection
    def status_bits(self):
        temp = self.reg()
        bits = self.rng.choice([MSTATUS_SUM, MSTATUS_MXR, MSTATUS_SUM | MSTATUS_MXR])
        register = "mstatus" if self.mode == "M" else "sstatus"
        self.emit(f"li {temp}, {bits}")
        self.emit(f"{self.rng.choice(['csrs', 'csrc'])} {register}, {temp}")
        for _ in range(self.rng.randint(0, 3)):
            if self.mode == "S":
                self.window_access()

    def switch_satp(self):
        temp = self.reg()
        root = self.rng.choice(["sys_root39", "sys_root48"])
        mode = 9 if root == "sys_root48" else 8
        self.emit(f"la {temp}, {root}")
        self.emit(f"srli {temp}, {temp}, 12")
        mode_reg = self.reg((temp,))
        self.emit(f"li {mode_reg}, {mode << 60}")
        self.emit(f"or {temp}, {temp}, {mode_reg}")
        self.emit(f"csrw satp, {temp}")
        if self.rng.random() < 0.5:
            self.emit("sfence.vma")

    def remap(self):
        temp = self.reg()
        value = self.reg((temp,))
        if self.rng.random() < 0.6:
            # the read-write page moves between two physical pages
            target = self.rng.choice(["sys_page_a", "sys_page_b"])
            index, flags = PAGE_TOGGLE, WINDOW_PAGES[PAGE_TOGGLE][1]
        else:
            # A and D go back to clear, for the walkers to set again
            target = "sys_page_c"
            index, flags = PAGE_AD, WINDOW_PAGES[PAGE_AD][1]
        self.emit(f"la {value}, {target}")
        self.emit(f"srli {value}, {value}, 12")
        self.emit(f"slli {value}, {value}, 10")
        self.emit(f"ori {value}, {value}, {flags}")
        self.emit(f"la {temp}, sys_l0_window")
        self.emit(f"sd {value}, {index * 8}({temp})")
        self.straight(self.rng.randint(0, 2), (temp,))
        if self.rng.random() < 0.5:
            self.emit("sfence.vma")
        else:
            self.emit(f"li {temp}, {WINDOW + index * 4096}")
            self.emit(f"sfence.vma {temp}")
        if self.mode == "S":
            for _ in range(self.rng.randint(1, 3)):
                self.emit(f"li {temp}, {WINDOW + index * 4096 + self.rng.randrange(0, 2048, 8)}")
                self.emit(f"{self.rng.choice(['ld', 'sd'])} {self.reg((temp,))}, 0({temp})")

    def pmp(self):
        temp = self.reg()
        if self.rng.random() < 0.3:
            self.emit(f"li {temp}, 0x1f00")
        else:
            page = self.rng.choice(["sys_page_a", "sys_page_b", "sys_page_c"])
            self.emit(f"la {temp}, {page}")
            self.emit(f"srli {temp}, {temp}, 2")
            self.emit(f"ori {temp}, {temp}, 0x1ff")
            self.emit(f"csrw pmpaddr0, {temp}")
            self.emit(f"li {temp}, {0x1f00 | 0x18 | self.rng.choice([0, 1, 3, 4, 5])}")
        self.emit(f"csrw pmpcfg0, {temp}")

    def adue(self):
        temp = self.reg()
        self.emit(f"li {temp}, {1 << 61}")
        self.emit(f"{self.rng.choice(['csrs', 'csrs', 'csrc'])} menvcfg, {temp}")

    # code changes
    def modify_code(self):
        base = self.reg()
        value = self.reg((base,))
        target = self.reg((base, value))
        words = []
        for _ in range(self.rng.randint(1, SLOT_WORDS - 1)):
            rd = int(self.reg((base, value, target))[1:])
            rs = int(self.reg((base, value, target))[1:])
            imm = self.rng.randint(-2048, 2047)
            words.append(self.rng.choice([addi_word, xori_word])(rd, rs, imm))
        words.append(SLOT_RETURN)
        if self.rng.random() < 0.5:
            self.emit(f"la {base}, sys_slot")
            self.emit(f"jalr {base}")
        self.emit(f"la {base}, sys_slot")
        for index, word in enumerate(words):
            self.emit(f"li {value}, {word}")
            self.emit(f"sw {value}, {index * 4}({base})")
        self.emit("fence.i")
        if self.mode == "S" and self.rng.random() < 0.5:
            self.emit(f"li {target}, {WINDOW + PAGE_SLOT * 4096}")
            self.emit(f"jalr {target}")
        else:
            self.emit(f"jalr {base}")

    def straddle_call(self):
        temp = self.reg()
        site = self.rng.randrange(len(self.sites))
        self.emit(f"la {temp}, .Lsite{site}")
        self.emit(f"jalr {temp}")

    # calls deeper than the return stack
    def deep_call(self):
        self.emit(f"li x30, {self.rng.randint(12, 40)}")
        self.emit(f"call .Lrecurse{self.rng.randrange(2)}")

    # interrupts and waiting
    def arm_timer(self, delay=None):
        temp = self.reg()
        value = self.reg((temp,))
        self.emit(f"li {temp}, {DEVICE_MTIME}")
        self.emit(f"ld {value}, 0({temp})")
        self.emit(f"addi {value}, {value}, {delay or self.rng.randint(5, 600)}")
        self.emit(f"sd {value}, {DEVICE_MTIMECMP - DEVICE_MTIME}({temp})")

    def wait(self):
        self.arm_timer(self.rng.randint(5, 300))
        if self.mode == "M" and self.rng.random() < 0.5:
            self.emit(f"csrsi mstatus, {MSTATUS_MIE}")
        self.emit("wfi")

    def machine_interrupts(self):
        temp = self.reg()
        kind = self.rng.randrange(100)
        if kind < 35:
            self.emit(f"li {temp}, {MIE_ALL}")
            self.emit(f"csrs mie, {temp}")
        elif kind < 60:
            self.emit(f"{self.rng.choice(['csrsi', 'csrci'])} mstatus, {MSTATUS_MIE}")
        elif kind < 80:
            self.emit(f"li {temp}, {self.rng.choice([0x2, 0x20, 0x200])}")
            self.emit(f"csrs mip, {temp}")
        else:
            self.emit(f"li {temp}, {DEVICE_INT_CTRL}")
            value = self.reg((temp,))
            self.emit(f"li {value}, {self.rng.choice([1, 2, 4])}")
            self.emit(f"sd {value}, 0({temp})")

    def supervisor_interrupts(self):
        temp = self.reg()
        if self.rng.random() < 0.5:
            self.emit(f"{self.rng.choice(['csrsi', 'csrci'])} sstatus, 2")
        else:
            self.emit(f"li {temp}, 2")
            self.emit(f"csrs {'sip' if self.software_to_s else 'sstatus'}, {temp}")

    def reservation(self):
        address = self.reg()
        loaded = self.reg((address,))
        result = self.reg((address, loaded))
        self.emit(f"andi {address}, {self.reg()}, 0x7f8")
        self.emit(f"add {address}, {address}, tp")
        top = self.new_label()
        self.place(top)
        self.emit(f"lr.d {loaded}, ({address})")
        self.emit(f"addi {loaded}, {loaded}, {self.rng.randint(-2048, 2047)}")
        self.emit(f"sc.d {result}, {loaded}, ({address})")
        self.emit(f"bnez {result}, {top}")
        for _ in range(self.rng.randint(0, 2)):
            self.emit(f"amo{self.rng.choice(['add', 'xor', 'or', 'max'])}.d "
                      f"{self.reg((address,))}, {self.source()}, ({address})")

    # counters, checked by the program itself with interrupts off
    def counters(self):
        value = self.reg()
        seen = self.reg((value,))
        fail = self.new_label()
        done = self.new_label()
        self.emit(f"csrci mstatus, {MSTATUS_MIE}")
        self.emit(f"li {value}, {self.rng.getrandbits(40)}")
        if self.rng.random() < 0.5:
            self.emit("csrsi mcountinhibit, 4")
            self.emit(f"csrw minstret, {value}")
            self.straight(self.rng.randint(1, 4), (value, seen))
            self.emit(f"csrr {seen}, minstret")
            self.emit("csrci mcountinhibit, 4")
        else:
            count = self.rng.randint(1, 4)
            self.emit(f"csrw minstret, {value}")
            for _ in range(count):
                self.emit(f"addi {self.reg((value, seen))}, {self.source()}, {self.immediate()}")
            self.emit(f"csrr {seen}, minstret")
            self.emit(f"addi {value}, {value}, {count}")
        self.emit(f"bne {value}, {seen}, {fail}")
        self.emit("csrsi mcountinhibit, 1")
        self.emit(f"csrr {value}, mcycle")
        self.straight(self.rng.randint(1, 4), (value, seen))
        self.emit(f"csrr {seen}, mcycle")
        self.emit("csrci mcountinhibit, 1")
        self.emit(f"beq {value}, {seen}, {done}")
        self.place(fail)
        self.emit("li a0, 0x3fe")
        self.emit("j dgf_exit")
        self.place(done)

    def rounding(self):
        temp = self.reg()
        self.emit(f"csrwi frm, {self.rng.randint(5, 7)}")
        self.emit(f"fadd.d f{self.rng.randrange(32)}, f{self.rng.randrange(32)}, "
                  f"f{self.rng.randrange(32)}")
        self.emit(f"fmul.s f{self.rng.randrange(32)}, f{self.rng.randrange(32)}, "
                  f"f{self.rng.randrange(32)}, rtz")
        self.emit(f"frcsr {temp}")
        self.emit(f"csrwi frm, {self.rng.randint(0, 4)}")
        for _ in range(self.rng.randint(1, 3)):
            self.floating()
        self.emit(f"frflags {self.reg()}")

    # an interrupt between the mepc write and mret would move mepc, so both run with MIE clear
    def enter_supervisor(self):
        temp = self.reg()
        label = self.new_label()
        self.emit(f"csrci mstatus, {MSTATUS_MIE}")
        self.emit(f"li {temp}, {MSTATUS_MPP}")
        self.emit(f"csrc mstatus, {temp}")
        self.emit(f"li {temp}, 0x800")
        self.emit(f"csrs mstatus, {temp}")
        self.emit(f"la {temp}, {label}")
        self.emit(f"csrw mepc, {temp}")
        self.emit("mret")
        self.place(label)
        self.mode = "S"

    def step(self):
        kind = self.rng.randrange(100)
        if kind < 30:
            self.body(1, (), nested=True)
        elif kind < 40:
            self.shadow()
        elif kind < 46:
            self.trap_op()
        elif kind < 50:
            self.remap()
        elif kind < 53:
            self.switch_satp()
        elif kind < 56:
            self.status_bits()
        elif kind < 60:
            self.modify_code()
        elif kind < 64:
            self.straddle_call()
        elif kind < 67:
            self.deep_call()
        elif kind < 70:
            self.arm_timer()
        elif kind < 72:
            self.wait()
        elif kind < 76:
            self.reservation()
        elif kind < 79:
            self.rounding()
        elif kind < 83:
            self.loop()
        elif self.mode == "S":
            if kind < 88:
                for _ in range(self.rng.randint(1, 3)):
                    self.window_access()
            elif kind < 90:
                self.supervisor_interrupts()
            else:
                self.emit("ecall")
                self.mode = "M"
        else:
            if kind < 86:
                self.mprv_section()
            elif kind < 88:
                self.pmp()
            elif kind < 89:
                self.adue()
            elif kind < 93:
                self.machine_interrupts()
            elif kind < 95:
                self.counters()
            else:
                self.enter_supervisor()

    # the vector skips a faulting instruction, resumes a failed fetch at ra, and turns ecall
    # from S-mode into a return to M-mode
    def vector(self):
        lines = """
  .align 2
sys_vector:
  csrrw t0, mscratch, t0
  sd t1, 0(t0)
  sd t2, 8(t0)
  csrr t1, mcause
  bltz t1, .Lsys_interrupt
  li t2, 9
  beq t1, t2, .Lsys_ecall_s
  li t2, 1
  beq t1, t2, .Lsys_fetch
  li t2, 12
  beq t1, t2, .Lsys_fetch
  csrr t1, mepc
  lhu t2, 0(t1)
  andi t2, t2, 3
  addi t1, t1, 2
  xori t2, t2, 3
  bnez t2, 1f
  addi t1, t1, 2
1:
  csrw mepc, t1
  j .Lsys_return
.Lsys_ecall_s:
  li t1, 0x1800
  csrs mstatus, t1
  csrr t1, mepc
  addi t1, t1, 4
  csrw mepc, t1
  j .Lsys_return
.Lsys_fetch:
  csrw mepc, ra
  j .Lsys_return
.Lsys_interrupt:
  slli t1, t1, 1
  srli t1, t1, 1
  li t2, 7
  bne t1, t2, 1f
  li t1, 0x10000018
  li t2, -1
  sd t2, 0(t1)
  j .Lsys_return
1:
  li t2, 1
  sll t2, t2, t1
  csrc mip, t2
  csrc mie, t2
  li t1, 0x10000010
  sd zero, 0(t1)
.Lsys_return:
  ld t1, 0(t0)
  ld t2, 8(t0)
  csrrw t0, mscratch, t0
  mret
"""
        return lines.strip("\n").split("\n")

    # the S-mode vector handles the delegated exceptions as the M-mode one does, and the
    # delegated software interrupt by clearing it
    def supervisor_vector(self):
        lines = """
  .align 2
sys_supervisor_vector:
  csrrw t0, sscratch, t0
  sd t1, 0(t0)
  sd t2, 8(t0)
  csrr t1, scause
  bltz t1, .Lsys_s_interrupt
  li t2, 12
  beq t1, t2, .Lsys_s_fetch
  csrr t1, sepc
  lhu t2, 0(t1)
  andi t2, t2, 3
  addi t1, t1, 2
  xori t2, t2, 3
  bnez t2, 1f
  addi t1, t1, 2
1:
  csrw sepc, t1
  j .Lsys_s_return
.Lsys_s_fetch:
  csrw sepc, ra
  j .Lsys_s_return
.Lsys_s_interrupt:
  li t1, 2
  csrc sip, t1
.Lsys_s_return:
  ld t1, 0(t0)
  ld t2, 8(t0)
  csrrw t0, sscratch, t0
  sret
"""
        return lines.strip("\n").split("\n")

    def recursion(self, index):
        self.place(f".Lrecurse{index}")
        self.emit("addi sp, sp, -16")
        self.emit("sd ra, 8(sp)")
        self.straight(self.rng.randint(0, 3), ("x1",))
        self.emit("addi x30, x30, -1")
        leaf = self.new_label()
        self.emit(f"beqz x30, {leaf}")
        if index == 1 and self.rng.random() < 0.5:
            temp = self.reg(("x1",))
            self.emit(f"la {temp}, .Lrecurse{index}")
            self.emit(f"jalr {temp}")
        else:
            self.emit(f"call .Lrecurse{index}")
        self.place(leaf)
        self.straight(self.rng.randint(0, 2), ("x1",))
        self.emit("ld ra, 8(sp)")
        self.emit("addi sp, sp, 16")
        self.emit("ret")

    # Each site's last instruction starts two bytes before a page boundary. Sizes are fixed
    # by naming the compressed forms and turning compression off for the rest.
    def straddle_area(self):
        out = ["", "  .section .text.straddle, \"ax\", @progbits", "  .option push",
               "  .option norelax", "  .align 12", "sys_straddle:"]
        for page in range(STRADDLE_PAGES + 1):
            if page > 0:
                out.append(f".Lcontinue{page - 1}:")
                for _ in range(self.rng.randint(0, 3)):
                    out.append(f"  c.addi x{self.rng.randrange(5, 29)}, {self.rng.randint(1, 31)}")
                out.append(f".Ltarget{page - 1}:")
                out.append("  c.jr ra")
            if page == STRADDLE_PAGES:
                break
            entry = []
            size = 0
            for _ in range(self.rng.randint(0, 3)):
                if self.rng.random() < 0.5:
                    entry.append(f"  c.addi x{self.rng.randrange(5, 29)}, {self.rng.randint(1, 31)}")
                    size += 2
                else:
                    entry.append(f"  .option norvc\n  xori x{self.rng.randrange(5, 29)}, "
                                 f"x{self.rng.randrange(5, 29)}, {self.rng.randint(-2048, 2047)}"
                                 "\n  .option rvc")
                    size += 4
            last = self.rng.randrange(5)
            rd = self.rng.randrange(5, 29)
            if last == 0:
                tail = f"addi x{rd}, x{self.rng.randrange(5, 29)}, {self.rng.randint(-2048, 2047)}"
            elif last == 1:
                tail = f"ld x{rd}, {self.rng.randrange(-2048, 2040, 8)}(tp)"
            elif last == 2:
                tail = f"beq x0, x0, .Ltarget{page}"
            elif last == 3:
                tail = f"jal x0, .Ltarget{page}"
            else:
                tail = f"mul x{rd}, x{self.rng.randrange(5, 29)}, x{self.rng.randrange(5, 29)}"
            out.append(f"  .org {page * 4096 + 4094 - size}")
            out.append(f".Lsite{page}:")
            if page == 0:
                self.site_offset = 4094 - size
            out += entry
            out.append(f"  .option norvc\n  {tail}\n  .option rvc")
            self.sites.append(page)
        out.append("  .option pop")
        return out

    def setup(self):
        mode = 9 if self.sv48 else 8
        text = f"""
  la tp, rand_window + 2048
  la t0, sys_vector
  csrw mtvec, t0
  la t0, sys_save
  csrw mscratch, t0
  la t0, sys_supervisor_vector
  csrw stvec, t0
  la t0, sys_supervisor_save
  csrw sscratch, t0
  li t0, 7
  csrw mcounteren, t0
  li t0, -1
  li t1, 0x10000018
  sd t0, 0(t1)

  li t0, -1
  csrw pmpaddr1, t0
  li t0, 0x1f00
  csrw pmpcfg0, t0

  la a0, sys_root39
  la a1, sys_root48
  la a2, sys_l1_main
  la a3, sys_l0_main
  la a4, sys_l1_window
  la a5, sys_l0_window

  li t0, {PTE_V | PTE_R | PTE_W | PTE_A | PTE_D}
  sd t0, 0(a0)
  srli t0, a4, 2
  ori t0, t0, {PTE_V}
  sd t0, 8(a0)
  srli t0, a2, 2
  ori t0, t0, {PTE_V}
  sd t0, 16(a0)
  srli t0, a0, 2
  ori t0, t0, {PTE_V}
  sd t0, 0(a1)
  srli t0, a3, 2
  ori t0, t0, {PTE_V}
  sd t0, 0(a2)
  srli t0, a5, 2
  ori t0, t0, {PTE_V}
  sd t0, 0(a4)

  li t0, 0x80000000
  srli t0, t0, 2
  ori t0, t0, {LEAF_RWX}
  li t1, 0x1000 >> 2
  li t2, 512
1:
  sd t0, 0(a3)
  add t0, t0, t1
  addi a3, a3, 8
  addi t2, t2, -1
  bnez t2, 1b

  li t1, 0x200000 >> 2
  li t2, 511
  addi a2, a2, 8
1:
  sd t0, 0(a2)
  add t0, t0, t1
  addi a2, a2, 8
  addi t2, t2, -1
  bnez t2, 1b
"""
        lines = text.strip("\n").split("\n")
        lines += [f"  li t0, {sum(1 << cause for cause in self.delegated)}", "  csrw medeleg, t0",
                  f"  li t0, {2 if self.software_to_s else 0}", "  csrw mideleg, t0"]
        for index, page in enumerate(WINDOW_PAGES):
            if page is None:
                continue
            label, flags = page
            lines += [f"  la t0, {label}", "  srli t0, t0, 2", f"  ori t0, t0, {flags}",
                      f"  sd t0, {index * 8}(a5)"]
        lines += [f"  srli t0, a{1 if self.sv48 else 0}, 12", f"  li t1, {mode << 60}",
                  "  or t0, t0, t1", "  csrw satp, t0", "  sfence.vma",
                  f"  li t0, {MIE_ALL}", "  csrw mie, t0"]
        return lines

    def program(self):
        self.straddle = self.straddle_area()
        out = ['#include "dgf_test.h"', "", "  .text", "  .globl main", "main:"]
        out += self.setup()
        self.lines = []
        self.emit(f"li x29, {self.signed64(self.rng.getrandbits(64) | 1)}")
        for i, r in enumerate(f"f{n}" for n in range(32)):
            self.emit(f"li x5, {self.signed64(self.rng.getrandbits(64))}")
            self.emit(f"fmv.d.x {r}, x5")
        for r in self.free:
            self.emit(f"li {r}, {self.signed64(self.constant())}")
        for _ in range(self.blocks):
            self.step()
        self.emit("li a0, 0")
        self.emit("j dgf_exit")
        for leaf in range(max(self.leaves, 1)):
            self.place(f".Lleaf{leaf}")
            self.straight(self.rng.randint(1, 6), ("x1",))
            self.emit("ret")
        self.recursion(0)
        self.recursion(1)
        out += self.lines
        out += self.vector()
        out += self.supervisor_vector()
        out += self.straddle
        out += ["", "  .data", "  .align 12", "rand_window:"]
        for _ in range(512):
            out.append(f"  .dword 0x{self.rng.getrandbits(64):016x}")
        for name in ("sys_page_a", "sys_page_b", "sys_page_c"):
            out += ["  .align 12", f"{name}:"]
            out += [f"  .dword 0x{self.rng.getrandbits(64):016x}" for _ in range(512)]
        out += ["  .align 12", "sys_slot:", f"  .word {SLOT_RETURN}", "  .zero 4092",
                "  .align 3", "sys_save:", "  .zero 16", "sys_supervisor_save:", "  .zero 16"]
        out += ["", "  .bss"]
        for name in ("sys_root39", "sys_root48", "sys_l1_main", "sys_l0_main", "sys_l1_window",
                     "sys_l0_window"):
            out += ["  .align 12", f"{name}:", "  .zero 4096"]
        return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=250)
    parser.add_argument("-o", "--output", default="-")
    args = parser.parse_args()

    generator = SystemGenerator(args.seed, args.blocks, sv48=args.seed % 2 == 0)
    text = generator.program()
    if args.output == "-":
        sys.stdout.write(text)
    else:
        with open(args.output, "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
