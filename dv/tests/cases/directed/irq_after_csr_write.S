/*
 * A CSR write makes SSIP pending and enabled, and the interrupt must be taken
 * before the next macro-op: xepc holds that macro-op's pc, its effect is not
 * seen at the trap, and it takes effect exactly once after the return.
 */
#include "dgf_test.h"

#define SSIP      (1 << IRQ_S_SOFT)
#define SSI_CAUSE ((1 << 63) | IRQ_S_SOFT)
#define OLD       0x0123456789abcdef
#define NEW       0x1111000022220000
#define IO_VALUE  0x7654321000000000
#define PAIR_VALUE 0x12345678
#define SENTINEL  -7

/* machine-mode writes: all but the last condition, then the write */
.macro ARM_MSTATUS
  csrci mstatus, MSTATUS_MIE
  li t0, SSIP
  csrw mie, t0
  csrsi mip, SSIP
.endm
.macro FIRE_MSTATUS
  csrsi mstatus, MSTATUS_MIE
.endm

.macro ARM_MIP
  csrci mip, SSIP
  li t0, SSIP
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
.endm
.macro FIRE_MIP
  csrsi mip, SSIP
.endm

.macro ARM_MIE
  csrw mie, zero
  csrsi mip, SSIP
  csrsi mstatus, MSTATUS_MIE
.endm
.macro FIRE_MIE
  csrsi mie, SSIP
.endm

.macro DISARM_M
  csrci mstatus, MSTATUS_MIE
  csrci mip, SSIP
  csrw mie, zero
.endm

/* supervisor-mode writes, with SSIP delegated */
.macro ARM_SSTATUS
  csrci sstatus, MSTATUS_SIE
  csrsi sie, SSIP
  csrsi sip, SSIP
.endm
.macro FIRE_SSTATUS
  csrsi sstatus, MSTATUS_SIE
.endm

.macro ARM_SIE
  csrci sie, SSIP
  csrsi sip, SSIP
  csrsi sstatus, MSTATUS_SIE
.endm
.macro FIRE_SIE
  csrsi sie, SSIP
.endm

.macro ARM_SIP
  csrci sip, SSIP
  csrsi sie, SSIP
  csrsi sstatus, MSTATUS_SIE
.endm
.macro FIRE_SIP
  csrsi sip, SSIP
.endm

.macro DISARM_S
  csrci sstatus, MSTATUS_SIE
  csrci sip, SSIP
  csrci sie, SSIP
.endm

/* next macro-ops: set up, the op itself, and its effect after the return */
.macro PREP_ADDI
.endm
.macro OP_ADDI
  addi a0, a2, 1
.endm
.macro POST_ADDI
  li t0, NEW + 1
  bne a0, t0, dgf_fail
  ld t0, 0(a1)
  EXPECT t0, OLD
.endm

.macro PREP_LOAD
.endm
.macro OP_LOAD
  ld a0, 0(a1)
.endm
.macro POST_LOAD
  EXPECT a0, OLD
.endm

.macro PREP_STORE
.endm
.macro OP_STORE
  sd a2, 0(a1)
.endm
.macro POST_STORE
  ld t0, 0(a1)
  EXPECT t0, NEW
.endm

.macro PREP_AMO
.endm
.macro OP_AMO
  amoadd.d a0, a2, (a1)
.endm
.macro POST_AMO
  EXPECT a0, OLD
  ld t0, 0(a1)
  EXPECT t0, OLD + NEW
.endm

/* the interrupt clears the reservation, so the SC fails after the return */
.macro PREP_SC_RESERVED
  lr.d t0, (a1)
.endm
.macro OP_SC_RESERVED
  sc.d a0, a2, (a1)
.endm
.macro POST_SC_RESERVED
  EXPECT a0, 1
  ld t0, 0(a1)
  EXPECT t0, OLD
.endm

.macro PREP_SC_FREE
  sc.d t0, zero, (a3)
.endm
.macro OP_SC_FREE
  sc.d a0, a2, (a1)
.endm
.macro POST_SC_FREE
  EXPECT a0, 1
  ld t0, 0(a1)
  EXPECT t0, OLD
.endm

/* the LR runs after the return, so its reservation holds for the SC */
.macro PREP_LR
.endm
.macro OP_LR
  lr.d a0, (a1)
.endm
.macro POST_LR
  sc.d t1, a2, (a1)
  EXPECT a0, OLD
  EXPECT t1, 0
  ld t0, 0(a1)
  EXPECT t0, NEW
.endm

/* mtimecmp reads back what was written and has no side effect, also on Spike */
.macro PREP_IO
.endm
.macro OP_IO
  ld a0, 0(s0)
.endm
.macro POST_IO
  EXPECT a0, IO_VALUE
.endm

.macro PREP_FUSED
.endm
.macro OP_FUSED
  lui a0, %hi(PAIR_VALUE)
  addi a0, a0, %lo(PAIR_VALUE)
.endm
.macro POST_FUSED
  EXPECT a0, PAIR_VALUE
.endm

/*
 * One write followed by one macro-op. The handler records the cause, xepc
 * and the target doubleword at the trap, puts SENTINEL in a0 and clears
 * SSIP.
 */
.macro CASE number, write, disarm, op
  CHECK \number
  li t0, OLD
  sd t0, 0(a1)
  li s6, 0
  li s7, 0
  li s10, 0
  li a0, 0
  mv t3, s4
  ARM_\write
  PREP_\op
  FIRE_\write
7:
  OP_\op
  \disarm

  CHECK \number + 1
  addi t3, t3, 1
  bne s4, t3, dgf_fail
  CHECK \number + 2
  EXPECT s6, SSI_CAUSE
  CHECK \number + 3
  la t0, 7b
  bne s7, t0, dgf_fail
  CHECK \number + 4
  EXPECT s10, OLD
  CHECK \number + 5
  POST_\op
.endm

.macro ALL_OPS base, write, disarm
  CASE \base + 0, \write, \disarm, ADDI
  CASE \base + 10, \write, \disarm, LOAD
  CASE \base + 20, \write, \disarm, STORE
  CASE \base + 30, \write, \disarm, AMO
  CASE \base + 40, \write, \disarm, SC_RESERVED
  CASE \base + 50, \write, \disarm, SC_FREE
  CASE \base + 60, \write, \disarm, LR
  CASE \base + 70, \write, \disarm, IO
  CASE \base + 80, \write, \disarm, FUSED
.endm

  .text
  .globl main
main:
  la t0, csr_mhandler
  csrw mtvec, t0
  la t0, csr_shandler
  csrw stvec, t0
  li s0, DGF_MTIMECMP
  li t0, IO_VALUE
  sd t0, 0(s0)
  ld t0, 0(s0)
  CHECK 1
  EXPECT t0, IO_VALUE
  la a1, target
  li a2, NEW
  la a3, spare
  li s4, 0

  /* machine mode */
  ALL_OPS 100, MSTATUS, DISARM_M
  ALL_OPS 200, MIP, DISARM_M
  ALL_OPS 300, MIE, DISARM_M

  /* supervisor mode, SSIP delegated */
  li t0, SSIP
  csrw mideleg, t0
  la a7, 1f
  ENTER_MODE PRV_S, 2f
2:
  ALL_OPS 400, SSTATUS, DISARM_S
  ALL_OPS 500, SIE, DISARM_S
  ALL_OPS 600, SIP, DISARM_S
  ecall
1:
  csrw mideleg, zero
  li t0, -1
  sd t0, 0(s0)
  PASS

/* SSIP taken in M-mode; an ecall from S-mode resumes at a7 in M-mode */
  .align 2
csr_mhandler:
  csrr s8, mcause
  li s9, CAUSE_ECALL_S
  beq s8, s9, 1f
  bgez s8, 9f
  mv s6, s8
  csrr s7, mepc
  ld s10, 0(a1)
  li a0, SENTINEL
  csrci mip, SSIP
  addi s4, s4, 1
  mret
1:
  csrw mepc, a7
  li s9, MSTATUS_MPP
  csrs mstatus, s9
  li s9, MSTATUS_MPIE
  csrc mstatus, s9
  mret
9:
  li s11, 900
  j dgf_fail

/* SSIP taken in S-mode */
  .align 2
csr_shandler:
  csrr s6, scause
  csrr s7, sepc
  ld s10, 0(a1)
  li a0, SENTINEL
  csrci sip, SSIP
  addi s4, s4, 1
  sret

  .data
  .align 6
target:
  .dword 0
  .align 6
spare:
  .dword 0
