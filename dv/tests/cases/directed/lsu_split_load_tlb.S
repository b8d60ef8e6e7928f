/*
 * Runs on the core testbench only: Spike traps every misaligned access,
 * while the core splits it and translates both halves.
 *
 * Split loads in S-mode under Sv39, behind two divides that hold the head:
 *   1. across eight page pairs right after sfence.vma, with only the lower
 *      page touched, so the upper half misses the DTLB and walks,
 *   2. into an invalid page: a load page fault with mtval at the first
 *      byte of the upper page, and the destination left alone,
 *   3. out of the invalid page: mtval is the load's own address,
 *   4. into the invalid page on the wrong path of a late branch, which
 *      must never trap.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define WINDOW    0x40000000
#define PAGE(n)   (WINDOW + (n) * 4096)
#define LEAF      (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define HOLE      9

.macro EXPECT_MTVAL value
  TRAP_FIELD t5, DGF_TRAP_MTVAL
  li t6, \value
  bne t5, t6, dgf_fail
.endm

  .text
  .globl main
main:
  /* window pages 0 to 8 and 10 map to data pages 0 to 8 and 10; page 9 is invalid */
  la t0, root_table
  li t1, GIGA_MAIN
  sd t1, 16(t0)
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
  la t1, pages
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, LEAF
  li t2, 0
  li t3, 11
1:
  li t4, HOLE
  beq t2, t4, 2f
  sd t1, 0(t0)
2:
  addi t0, t0, 8
  addi t1, t1, 1 << 10
  addi t2, t2, 1
  bne t2, t3, 1b

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  /* the upper half misses the DTLB */
  CHECK 1
  li s0, 0
  li s1, 8
  li s2, 0
3:
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 4f
4:
  li a0, WINDOW
  slli t0, s0, 12
  add a0, a0, t0
  li t0, 4096
  add a1, a0, t0
  sfence.vma
  ld t1, 0(a0)
  LATE t3, zero
  ld a2, -3(a1)
  lw a3, -2(a1)
  lhu a4, -1(a1)
  add s2, s2, a2
  add s2, s2, a3
  add s2, s2, a4
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  addi s0, s0, 1
  bne s0, s1, 3b

  /* the upper half faults */
  CHECK 2
  li a2, 0x77
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li a0, PAGE(HOLE) - 5
  LATE t3, zero
5:
  ld a2, 0(a0)
  ecall
1:
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT_MEPC 5b
  EXPECT_MTVAL PAGE(HOLE)
  EXPECT a2, 0x77

  CHECK 3
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li a0, PAGE(HOLE) - 1
  LATE t3, zero
  lh a2, 0(a0)
  ecall
1:
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT_MTVAL PAGE(HOLE)
  EXPECT a2, 0x77

  /* the lower half faults */
  CHECK 4
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li a0, PAGE(HOLE + 1) - 6
  LATE t3, zero
  lw a2, 4(a0)
  ecall
1:
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT_MTVAL PAGE(HOLE + 1) - 2
  EXPECT a2, 0x77

  /* wrong path only: the branch is taken every time, late */
  CHECK 5
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li s0, 16
  li a0, PAGE(HOLE) - 3
3:
  LATE t3, zero
  beqz t3, 4f
  ld a2, 0(a0)
4:
  addi s0, s0, -1
  bnez s0, 3b
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a2, 0x77

  csrw satp, zero
  sfence.vma
  PASS

  .bss
  .align 12
root_table:
  .zero 4096
l1_table:
  .zero 4096
l0_table:
  .zero 4096

  .data
  .balign 4096
pages:
  .rept 11 * 4096
  .byte ((. - pages) * 13 + 5) & 0xff
  .endr
