#include "model_test.h"

  TEST_START

  # exceptions in M
  .word 0
  ebreak
  ecall
  csrr a0, misa
  csrr a0, mhartid
  csrr a0, mvendorid
  csrw misa, zero
  csrr a0, minstret
  csrw mscratch, a0
  csrrw a1, mscratch, sp
  csrrs a1, mscratch, zero
  li a0, 0xffff
  csrw medeleg, a0
  csrr a1, medeleg
  li a0, -1
  csrw mideleg, a0
  csrr a1, mideleg
  li a0, 0xffff
  csrw mie, a0
  csrr a1, mie
  csrw mie, zero
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mcountinhibit, zero
  li a0, 0x8000000000000123
  csrw mcause, a0
  csrw mtval, a0
  csrw mepc, a0
  csrr a1, mepc
  csrw sepc, a0
  csrr a1, sepc
  csrw satp, zero

  # supervisor without delegation
  RUN_IN_MODE(1, supervisor)
  # user without delegation
  RUN_IN_MODE(0, user)

  # delegate illegal instruction and breakpoint to S
  li a0, (1 << 2) | (1 << 3)
  csrw medeleg, a0
  RUN_IN_MODE(1, supervisor)
  RUN_IN_MODE(0, user)

  # trap-virtualization bits
  li a0, (1 << 20) | (1 << 21) | (1 << 22)
  csrs mstatus, a0
  csrw medeleg, zero
  RUN_IN_MODE(1, trapped)
  csrc mstatus, a0

  # software interrupts: M level, then delegated to S
  csrsi mstatus, 8
  li a0, 2
  csrs mie, a0
  csrs mip, a0
  nop
  csrci mstatus, 8
  csrw mideleg, a0
  RUN_IN_MODE(1, soft_s)
  csrw mideleg, zero
  csrw mie, zero

  # mstatus fields and mpp legalization
  li a0, 0x1000
  csrc mstatus, a0
  li a0, 0x800
  csrs mstatus, a0
  csrr a1, mstatus
  li a0, 0x1800
  csrs mstatus, a0
  li a0, (1 << 17) | (1 << 18) | (1 << 19)
  csrs mstatus, a0
  csrr a1, mstatus
  csrc mstatus, a0
  csrr a1, sstatus

  TEST_PASS

supervisor:
  csrr a0, sstatus
  li a1, (1 << 18)
  csrs sstatus, a1
  csrr a0, sstatus
  csrc sstatus, a1
  csrw sscratch, a0
  csrr a0, sscratch
  csrr a0, stvec
  csrr a0, instret
  csrr a0, cycle
  csrr a0, hpmcounter3
  csrr a0, sie
  csrr a0, sip
  csrr a0, satp
  csrr a0, mstatus
  csrw mscratch, a0
  .word 0
  ebreak
  sfence.vma
  fence.i
  ecall

user:
  csrr a0, instret
  csrr a0, sstatus
  csrr a0, cycle
  .word 0
  ebreak
  wfi
  sret
  mret
  sfence.vma
  ecall

trapped:
  csrr a0, satp
  sfence.vma
  wfi
  sret
  ecall

soft_s:
  csrsi sstatus, 2
  csrr a0, sie
  li a0, 2
  csrs sie, a0
  csrs sip, a0
  nop
  csrc sie, a0
  ecall

  TEST_HANDLERS
