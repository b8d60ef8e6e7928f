/*
 * A micro-BTB target on the wrong path lies in a page that the ITLB faults
 * on, and nothing may trap. S-mode runs a loop at the end of a code page
 * under Sv39, whose branch is taken into the next page until the micro-BTB
 * entry saturates. The next page's leaf is then made to fault and flushed,
 * and the branch is never taken again: first the full predictor still
 * predicts it taken, then only the micro-BTB does, until its counter falls
 * below the threshold. Fetch of the faulting page is on the wrong path
 * every time, and at least one walk must be counted for it. The page is
 * then mapped again and must run. This is done with an invalid leaf, a
 * leaf without X and a user leaf. It runs on the core testbench only,
 * because it counts walks.
 */
#include "dgf_test.h"

#define GIGA_MAIN    (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define WINDOW       0x40000000
#define PAGE_BYTES   0x1000
#define LEAF_CODE    (PTE_V | PTE_R | PTE_X | PTE_A)
#define LEAF_NO_X    (PTE_V | PTE_R | PTE_A)
#define LEAF_USER    (PTE_V | PTE_R | PTE_X | PTE_U | PTE_A)
#define TRAIN_TRIPS  64
#define WRONG_TRIPS  40
#define AGAIN_TRIPS  8
#define EVENT_WALK   19

/* leaf for the physical page at label, with flags, in reg */
.macro LEAF_OF reg, label, flags
  la \reg, \label
  srli \reg, \reg, 12
  slli \reg, \reg, 10
  ori \reg, \reg, \flags
.endm

/* one pass in S-mode with the target leaf faulting as bad_leaf */
.macro WRONG_PATH number, bad_leaf
  CHECK \number
  la s1, l0_table + 2 * 8
  LEAF_OF s2, target_page, LEAF_CODE
  mv s3, \bad_leaf
  sd s2, 0(s1)
  sfence.vma
  li a5, 0
  EXPECT_TRAP 1f
  li t5, MSTATUS_MPP
  csrc mstatus, t5
  li t5, (PRV_S << 11)
  csrs mstatus, t5
  li t5, WINDOW + PAGE_BYTES
  la t6, s_entry
  la t4, code_page
  sub t6, t6, t4
  add t5, t5, t6
  csrw mepc, t5
  mret
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  CHECK (\number + 10)
  EXPECT a5, (TRAIN_TRIPS + AGAIN_TRIPS)
  TRAP_FIELD t0, DGF_TRAP_MCOUNT
  EXPECT t0, \number
  CHECK (\number + 20)
  beqz a6, dgf_fail
.endm

  .text
  .globl main
main:
  /* Sv39: main memory as one gigapage, the code and target pages in the window */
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
  LEAF_OF t1, code_page, LEAF_CODE
  sd t1, 8(t0)

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  /* walks on counter 3, readable from S-mode */
  li t0, EVENT_WALK
  csrw mhpmevent3, t0
  li t0, -1
  csrw mcounteren, t0
  csrw mcountinhibit, zero

  li s4, 0
  WRONG_PATH 1, s4
  LEAF_OF s4, target_page, LEAF_NO_X
  WRONG_PATH 2, s4
  LEAF_OF s4, target_page, LEAF_USER
  WRONG_PATH 3, s4

  csrw satp, zero
  sfence.vma
  PASS

/*
 * S-mode at the code page's window address. s1 holds the address of the
 * target page's leaf, s2 its mapped value and s3 its faulting one. a6
 * returns the walks counted while the leaf faults, after the refetch that
 * follows sfence.vma.
 */
  .section .text.window, "ax", @progbits
  .option push
  .option norvc
  .option norelax
  .balign PAGE_BYTES
code_page:
s_entry:
  li a1, 1
  li a0, TRAIN_TRIPS
  call loop
  sd s3, 0(s1)
  sfence.vma
  csrr a6, hpmcounter3
  li a1, 0
  li a0, WRONG_TRIPS
  call loop
  li a0, WRONG_TRIPS
  call loop
  csrr t0, hpmcounter3
  sub a6, t0, a6
  sd s2, 0(s1)
  sfence.vma
  li a1, 1
  li a0, AGAIN_TRIPS
  call loop
  ecall

  /* the loop's block ends the page */
  .skip (PAGE_BYTES - 32) - (. - code_page)
loop:
  addi a0, a0, -1
  bnez a1, far
back:
  bnez a0, loop
  ret
  .skip PAGE_BYTES - (. - code_page)
target_page:
far:
  addi a5, a5, 1
  j back
  .skip PAGE_BYTES - (. - target_page)
  .option pop

  .bss
  .align 12
root_table:
  .zero 4096
l1_table:
  .zero 4096
l0_table:
  .zero 4096
