/*
 * Every fusable pair (lui/addi, auipc/jalr, slli by one to three then add,
 * and a compare then beq or bne against x0), at several offsets in the
 * fetch block, checked against the same result reached another way. Then
 * each pair is split across a page boundary in Sv39 whose second page is
 * not mapped: the first half retires, and the fetch fault reports the pc of
 * the second instruction, or for a straddling instruction its own pc with
 * the address of the faulting half in mtval.
 */
#include "dgf_test.h"

#define WINDOW       0x40000000
#define CODE_PAGES   6
#define CODE_LEAF    (PTE_V | PTE_R | PTE_X | PTE_A)
#define PAGE_END(n)  (WINDOW + (2 * (n) + 1) * 4096)

/* enter S-mode size bytes before the end of code page n and expect the fault */
.macro SPLIT page, size, cause, epc, tval
  EXPECT_TRAP 9f
  ENTER_MODE PRV_S, (PAGE_END(\page) - \size)
9:
  EXPECT_MCAUSE \cause
  TRAP_FIELD t5, DGF_TRAP_MEPC
  li t6, \epc
  bne t5, t6, dgf_fail
  TRAP_FIELD t5, DGF_TRAP_MTVAL
  li t6, \tval
  bne t5, t6, dgf_fail
.endm

/* all pairs once, with lead c.nop instructions in front */
.macro PAIRS lead
  .balign 32
  .rept \lead
  c.nop
  .endr

  /* lui then addi of its rd */
  lui a0, %hi(0x12345678)
  addi a0, a0, %lo(0x12345678)
  ld t0, 0(s1)
  bne a0, t0, dgf_fail
  lui a0, %hi(-0x7654321)
  addi a0, a0, %lo(-0x7654321)
  ld t0, 8(s1)
  bne a0, t0, dgf_fail
  lui a1, 0x1f
  addi a1, a1, -3
  ld t0, 16(s1)
  bne a1, t0, dgf_fail

  /* auipc then jalr: a call, its return, and a jump */
  li a2, 0
1:
  auipc ra, %pcrel_hi(callee)
  jalr ra, %pcrel_lo(1b)(ra)
2:
  EXPECT a2, 0x55
  la t0, 2b
  bne ra, t0, dgf_fail
3:
  auipc t1, %pcrel_hi(4f)
  jalr zero, %pcrel_lo(3b)(t1)
  j dgf_fail
4:
  .option push
  .option norvc
5:
  auipc t2, 0
  jalr t2, 12(t2)
  j dgf_fail
  .option pop
  la t0, 5b + 8
  bne t2, t0, dgf_fail

  /* slli by one to three then add, either operand order */
  slli a3, s2, 1
  add a3, a3, s3
  sh1add t0, s2, s3
  bne a3, t0, dgf_fail
  slli a3, s2, 2
  add a3, s3, a3
  sh2add t0, s2, s3
  bne a3, t0, dgf_fail
  slli a3, s2, 3
  add a3, a3, s3
  sh3add t0, s2, s3
  bne a3, t0, dgf_fail
  slli a3, a3, 1
  add a3, a3, s3
  sh3add t0, s2, s3
  sh1add t0, t0, s3
  bne a3, t0, dgf_fail

  /* a pair that looks fusable but writes another register */
  slli a4, s2, 2
  add a3, a4, s3
  sh2add t0, s2, s3
  bne a3, t0, dgf_fail
  bne a4, t0, 6f
  j dgf_fail
6:
.endm

/* compare and branch pairs over a table of values */
.macro COMPARES lead
  .balign 32
  .rept \lead
  c.nop
  .endr
  slt t0, a0, a1
  bnez t0, 1f
  addi s4, s4, 1
1:
  add s0, s0, t0
  sltu t0, a0, a1
  beqz t0, 2f
  addi s5, s5, 1
2:
  add s0, s0, t0
  slti t0, a0, -5
  bnez t0, 3f
  addi s6, s6, 1
3:
  add s0, s0, t0
  sltiu t0, a1, 100
  beqz t0, 4f
  addi s7, s7, 1
4:
  add s0, s0, t0
.endm

  .text
  .globl main
main:
  la s1, expected
  li s2, 0x0123456789abcdef
  li s3, 0x1111

  CHECK 1
  PAIRS 0
  CHECK 2
  PAIRS 1
  CHECK 3
  PAIRS 2
  CHECK 4
  PAIRS 3

  /*
   * Counts of the fall-through paths of each compare and branch pair, and
   * the sum of the compare results, over every pair of table values.
   */
  CHECK 5
  li s0, 0
  li s4, 0
  li s5, 0
  li s6, 0
  li s7, 0
  la s8, values
  li s9, 0
outer:
  li s10, 0
inner:
  slli t1, s9, 3
  add t1, t1, s8
  ld a0, 0(t1)
  slli t1, s10, 3
  add t1, t1, s8
  ld a1, 0(t1)
  COMPARES 0
  COMPARES 1
  COMPARES 2
  COMPARES 3
  addi s10, s10, 1
  li t1, 12
  bltu s10, t1, inner
  addi s9, s9, 1
  bltu s9, t1, outer

  /* the same counts and results with min and minu */
  li a4, 0
  li a5, 0
  li a6, 0
  li a7, 0
  li s9, 0
outer2:
  li s10, 0
inner2:
  slli t1, s9, 3
  add t1, t1, s8
  ld a0, 0(t1)
  slli t1, s10, 3
  add t1, t1, s8
  ld a1, 0(t1)
  min t2, a0, a1
  bne t2, a1, 1f
  addi a4, a4, 1
1:
  minu t2, a0, a1
  beq t2, a1, 2f
  addi a5, a5, 1
2:
  li t3, -5
  min t2, a0, t3
  bne t2, t3, 3f
  addi a6, a6, 1
3:
  li t3, 100
  minu t2, a1, t3
  beq t2, t3, 4f
  addi a7, a7, 1
4:
  addi s10, s10, 1
  li t1, 12
  bltu s10, t1, inner2
  addi s9, s9, 1
  bltu s9, t1, outer2

  /* compare results summed over the four offsets */
  li t1, 2 * 144
  sub t1, t1, a4
  sub t1, t1, a6
  add t1, t1, a5
  add t1, t1, a7
  slli t1, t1, 2
  bne s0, t1, dgf_fail
  slli a4, a4, 2
  slli a5, a5, 2
  slli a6, a6, 2
  slli a7, a7, 2
  bne s4, a4, dgf_fail
  CHECK 6
  bne s5, a5, dgf_fail
  CHECK 7
  bne s6, a6, dgf_fail
  CHECK 8
  bne s7, a7, dgf_fail

  /* Sv39: each code page at an even window page, the odd one unmapped */
  la t0, root_table
  la t1, l1_table
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  sd t1, 8(t0)
  la t0, l1_table
  la t1, l0_table
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  sd t1, 0(t0)
  la t0, l0_table
  la t1, code_pages
  srli t1, t1, 12
  li t2, CODE_PAGES
1:
  slli t3, t1, 10
  ori t3, t3, CODE_LEAF
  sd t3, 0(t0)
  addi t0, t0, 16
  addi t1, t1, 1
  addi t2, t2, -1
  bnez t2, 1b
  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  /* lui whose addi is on the unmapped page */
  CHECK 10
  li a0, 0
  SPLIT 0, 4, CAUSE_FETCH_PAGE, PAGE_END(0), PAGE_END(0)
  EXPECT a0, 0x12345000

  /* auipc whose jalr is on the unmapped page */
  CHECK 11
  li t1, 0
  SPLIT 1, 4, CAUSE_FETCH_PAGE, PAGE_END(1), PAGE_END(1)
  EXPECT t1, PAGE_END(1) - 4 + 0x1000

  /* slli whose add is on the unmapped page */
  CHECK 12
  li a1, 0x321
  li a0, 0
  SPLIT 2, 4, CAUSE_FETCH_PAGE, PAGE_END(2), PAGE_END(2)
  EXPECT a0, 0x321 << 2

  /* slt whose bnez is on the unmapped page */
  CHECK 13
  li a0, -9
  li a1, 4
  li t0, 7
  SPLIT 3, 4, CAUSE_FETCH_PAGE, PAGE_END(3), PAGE_END(3)
  EXPECT t0, 1

  /* compressed slli whose add is on the unmapped page */
  CHECK 14
  li a0, 0x55
  SPLIT 4, 2, CAUSE_FETCH_PAGE, PAGE_END(4), PAGE_END(4)
  EXPECT a0, 0x55 << 3

  /* a long instruction across the boundary faults at its own pc */
  CHECK 15
  li a3, 0
  SPLIT 5, 4, CAUSE_FETCH_PAGE, PAGE_END(5) - 2, PAGE_END(5)
  EXPECT a3, 7

  csrw satp, zero
  sfence.vma
  PASS

callee:
  li a2, 0x55
  ret

/*
 * The first half of each pair ends its page. Relaxation stays off so the
 * .org positions hold.
 */
  .section .text.pages, "ax", @progbits
  .option push
  .option norelax
  .balign 4096
code_pages:
  .org 4096 - 4
  lui a0, 0x12345
  .org 2 * 4096 - 4
  auipc t1, 0x1
  .org 3 * 4096 - 4
  .option push
  .option norvc
  slli a0, a1, 2
  .option pop
  .org 4 * 4096 - 4
  slt t0, a0, a1
  .org 5 * 4096 - 2
  c.slli a0, 3
  .org 6 * 4096 - 4
  c.li a3, 7
  .option push
  .option norvc
  addi a3, a3, 5
  .option pop
  .option pop

  .section .rodata
  .balign 8
expected:
  .dword 0x12345678
  .dword -0x7654321
  .dword 0x1f000 - 3
values:
  .dword 0, 1, -1, 2, -2, 100, 99, -5, -6
  .dword 0x7fffffffffffffff, 0x8000000000000000, 0x123456789

  .bss
  .balign 4096
root_table:
  .zero 4096
l1_table:
  .zero 4096
l0_table:
  .zero 4096
