/*
 * A satp write moves a virtual block address to other code without
 * sfence.vma. The first table maps main memory to itself with a gigapage.
 * The second maps it to itself with 4 KiB pages, except that the page at
 * 0x80040000 is backed by the next one, whose block at 0x80040020 holds a
 * taken branch where the first has straight code. S-mode runs through the
 * straight block until the filter gates it, writes satp and calls the page
 * again, so the block with the branch is reached in order. The bound fetch
 * checker fails the run if it is predicted with the predictor arrays gated.
 * It runs on the core testbench only, because it counts gated blocks.
 */
#include "dgf_test.h"

#define TRIPS 24
#define EVENT_FILTER_GATED 14
#define PAGE_PLAIN  0x80040000
#define PAGE_BRANCH 0x80041000
#define LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

.macro POINTER table, index, next
  la t0, \next
  srli t0, t0, 2
  ori t0, t0, PTE_V
  la t1, \table
  sd t0, (\index * 8)(t1)
.endm

.macro SATP reg, table
  la \reg, \table
  srli \reg, \reg, 12
  li t0, SATP_MODE_SV39
  or \reg, \reg, t0
.endm

  /* main is kept inside one 1 KiB region of the filter, so that blocks
     released after a trap cannot evict the region of the pages */
  .text
  .balign 4096
  .globl main
main:
  li t0, EVENT_FILTER_GATED
  csrw mhpmevent3, t0
  csrw mhpmcounter3, zero
  csrw mcountinhibit, zero

  /* gigapage table */
  li t0, ((DGF_MAIN_BASE >> 12) << 10) | LEAF
  la t1, root_giga
  sd t0, 16(t1)

  /* 4 KiB table with the page swapped */
  la t1, l0
  li t0, ((DGF_MAIN_BASE >> 12) << 10) | LEAF
  li t2, 512
  li t3, 1 << 10
1:
  sd t0, 0(t1)
  add t0, t0, t3
  addi t1, t1, 8
  addi t2, t2, -1
  bnez t2, 1b
  li t0, ((PAGE_BRANCH >> 12) << 10) | LEAF
  la t1, l0
  sd t0, (0x40 * 8)(t1)
  POINTER l1, 0, l0
  POINTER root_pages, 2, l1

  SATP s5, root_giga
  SATP s6, root_pages

  /* straight under the first table, then the branch under the second */
  CHECK 1
  li s2, PAGE_PLAIN
  li s4, 0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  csrw satp, s5

  /* the loop and the switch after it are placed at a fixed offset in their
     fetch blocks, because whether the switch reaches the gated block in order
     depends on how the blocks around it are predicted */
  .balign 32
  .rept 4
  c.nop
  .endr
  li s1, TRIPS
3:
  li a0, 0
  jalr ra, 0(s2)
  add s4, s4, a0
  addi s1, s1, -1
  bnez s1, 3b
  csrw satp, s6
  li a0, 0
  jalr ra, 0(s2)
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a0, 14
  EXPECT s4, 16 * TRIPS
  csrr t0, mhpmcounter3
  beqz t0, dgf_fail

  /* the pages lie where the case needs them */
  CHECK 2
  la t0, plain
  EXPECT t0, PAGE_PLAIN
  la t0, branch
  EXPECT t0, PAGE_BRANCH
  PASS

  /* sixteen increments, or fourteen past a taken branch in the second block */
  .option push
  .option norvc
  .option norelax
  .section .text.pages, "ax", @progbits
  .balign 0x40000
plain:
  .rept 16
  addi a0, a0, 1
  .endr
  ret

  .balign 4096
branch:
  .rept 10
  addi a0, a0, 1
  .endr
  bnez a0, 1f
  addi a0, a0, 100
1:
  .rept 4
  addi a0, a0, 1
  .endr
  ret
  .option pop

  .data
  .balign 4096
root_giga:
  .zero 4096
root_pages:
  .zero 4096
l1:
  .zero 4096
l0:
  .zero 4096
