/*
 * A change of privilege moves a virtual block address to other code without
 * sfence.vma. Under Sv39 the pages at 0x80040000 and 0x80042000 are backed by
 * the pages that follow each of them, and everything else is mapped to
 * itself. The block at 0x80040020 is straight code in M-mode and holds a
 * taken branch in S-mode, and the block at 0x80042020 is the reverse.
 *
 * M-mode runs through its straight block until the filter gates it, writes
 * satp and returns to S-mode at the start of the page, so the block with the
 * branch is reached in order. S-mode then does the same with its own
 * straight block and traps to the start of the M-mode page, whose second
 * block holds the branch. The bound fetch checker fails the run if either block is
 * predicted with the predictor arrays gated. It runs on the core testbench
 * only, because it counts gated blocks.
 */
#include "dgf_test.h"

#define TRIPS 24
#define EVENT_FILTER_GATED 14
#define PAGE_M_PLAIN  0x80040000
#define PAGE_S_BRANCH 0x80041000
#define PAGE_M_BRANCH 0x80042000
#define PAGE_S_PLAIN  0x80043000
#define PAGE_S_VIEW   PAGE_M_BRANCH
#define LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)

.macro POINTER table, index, next
  la t0, \next
  srli t0, t0, 2
  ori t0, t0, PTE_V
  la t1, \table
  sd t0, (\index * 8)(t1)
.endm

.macro LEAF_AT table, index, address
  li t0, ((\address >> 12) << 10) | LEAF
  la t1, \table
  sd t0, (\index * 8)(t1)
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

  /* the first 2 MiB mapped to itself, but for two pages */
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
  LEAF_AT l0, 0x40, PAGE_S_BRANCH
  LEAF_AT l0, 0x42, PAGE_S_PLAIN
  POINTER l1, 0, l0
  POINTER root, 2, l1

  la s3, root
  srli s3, s3, 12
  li t0, SATP_MODE_SV39
  or s3, s3, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11)
  csrs mstatus, t0

  /* straight in M-mode, then mret into the block with the branch */
  CHECK 1
  li s2, PAGE_M_PLAIN

  /* the loop and the switch after it are placed at a fixed offset in their
     fetch blocks, because whether the switch reaches the gated block in order
     depends on how the blocks around it are predicted */
  .balign 32
  .rept 4
  c.nop
  .endr
  li s1, TRIPS
1:
  li a0, 0
  jalr ra, 0(s2)
  EXPECT a0, 16
  addi s1, s1, -1
  bnez s1, 1b
  csrr t0, mhpmcounter3
  beqz t0, dgf_fail

  EXPECT_TRAP 1f
  li a0, 0
  la ra, 2f
  csrw mepc, s2
  csrw satp, s3
  mret
2:
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a0, 14

  /* straight in S-mode, then a trap into the M-mode block with the branch */
  CHECK 2
  li t0, PAGE_M_BRANCH
  csrw mtvec, t0
  li s2, PAGE_S_VIEW
  li s4, 0
  csrw satp, s3
  ENTER_MODE PRV_S, 2f
2:
  .balign 32
  .rept 4
  c.nop
  .endr
  li s1, TRIPS
1:
  li a0, 0
  jalr ra, 0(s2)
  add s4, s4, a0
  addi s1, s1, -1
  bnez s1, 1b
  li a0, 0
  la ra, 1f
  ecall
1:
  la t0, dgf_trap_entry
  csrw mtvec, t0
  csrr t0, mcause
  EXPECT t0, CAUSE_ECALL_S
  EXPECT a0, 14
  EXPECT s4, 16 * TRIPS

  /* the pages lie where the case needs them */
  CHECK 3
  la t0, m_plain
  EXPECT t0, PAGE_M_PLAIN
  la t0, s_branch
  EXPECT t0, PAGE_S_BRANCH
  la t0, m_branch
  EXPECT t0, PAGE_M_BRANCH
  la t0, s_plain
  EXPECT t0, PAGE_S_PLAIN
  PASS

  /* sixteen increments, or fourteen past a taken branch in the second block */
  .option push
  .option norvc
  .option norelax
  .section .text.pages, "ax", @progbits
  .balign 0x40000
m_plain:
  .rept 16
  addi a0, a0, 1
  .endr
  ret

  .balign 4096
s_branch:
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

  .balign 4096
m_branch:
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

  .balign 4096
s_plain:
  .rept 16
  addi a0, a0, 1
  .endr
  ret
  .option pop

  .data
  .balign 4096
root:
  .zero 4096
l1:
  .zero 4096
l0:
  .zero 4096
