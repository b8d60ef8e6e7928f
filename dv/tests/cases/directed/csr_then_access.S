#include "dgf_test.h"

#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define WINDOW    0x40000000
#define USER_VA   (WINDOW + 0x1000)
#define EXEC_VA   (WINDOW + 0x2000)
#define LEAF_RW   (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)

/* point l0[index] of table at physical page label with flags */
.macro LEAF table, index, label, flags
  la t0, \label
  srli t0, t0, 2
  ori t0, t0, \flags
  la t1, \table
  sd t0, (\index * 8)(t1)
.endm

/* root[index] of table points at next */
.macro POINTER table, index, next
  la t0, \next
  srli t0, t0, 2
  ori t0, t0, PTE_V
  la t1, \table
  sd t0, (\index * 8)(t1)
.endm

/* satp value for root in t2 */
.macro SATP_OF root
  la t2, \root
  srli t2, t2, 12
  li t0, SATP_MODE_SV39
  or t2, t2, t0
.endm

  .text
  .globl main
main:
  /* two trees that differ only in the page behind WINDOW */
  la t0, root_a
  li t1, GIGA_MAIN
  sd t1, 16(t0)
  la t0, root_b
  sd t1, 16(t0)
  POINTER root_a, 1, l1_a
  POINTER root_b, 1, l1_b
  POINTER l1_a, 0, l0_a
  POINTER l1_b, 0, l0_b
  LEAF l0_a, 0, page_a, LEAF_RW
  LEAF l0_b, 0, page_b, LEAF_RW
  LEAF l0_a, 1, page_a, LEAF_RW | PTE_U
  LEAF l0_b, 1, page_a, LEAF_RW | PTE_U
  LEAF l0_a, 2, page_b, PTE_V | PTE_X | PTE_A
  LEAF l0_b, 2, page_b, PTE_V | PTE_X | PTE_A

  SATP_OF root_a
  mv s2, t2
  SATP_OF root_b
  mv s3, t2
  csrw satp, s2
  sfence.vma

  /* satp written in S-mode, each load right behind it */
  CHECK 1
  li a0, WINDOW
  li s4, 0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li s5, 16
3:
  csrw satp, s2
  ld a1, 0(a0)
  add s4, s4, a1
  csrw satp, s3
  ld a2, 0(a0)
  sub s4, s4, a2
  addi s5, s5, -1
  bnez s5, 3b
  csrw satp, s2
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  li t0, 16 * (0x1111 - 0x2222)
  bne s4, t0, dgf_fail

  /* SUM set and cleared in S-mode with a user-page load right behind */
  CHECK 2
  li a0, USER_VA
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li t0, MSTATUS_SUM
  csrs sstatus, t0
  ld a1, 0(a0)
  csrc sstatus, t0
  ld a2, 0(a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT a1, 0x1111

  /* MXR the same way on an execute-only page */
  CHECK 3
  li a0, EXEC_VA
  li a1, 0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li t0, MSTATUS_MXR
  csrs sstatus, t0
  ld a1, 0(a0)
  csrc sstatus, t0
  ld a2, 0(a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT a1, 0x2222

  /* PMP entry 0 over page_a, written right before MPRV loads through it */
  CHECK 4
  la t0, page_a
  srli t0, t0, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr0, t0
  li t0, 0x1f00 | 0x18 | 0x1
  csrw pmpcfg0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
  li a0, WINDOW
  ld a1, 0(a0)
  li t0, 0x1f00 | 0x18
  csrw pmpcfg0, t0
  EXPECT_TRAP 1f
  ld a2, 0(a0)
  FAIL
1:
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT a1, 0x1111
  li t0, 0x1f
  csrw pmpcfg0, t0
  PASS

  .data
  .align 12
root_a:
  .zero 4096
root_b:
  .zero 4096
l1_a:
  .zero 4096
l1_b:
  .zero 4096
l0_a:
  .zero 4096
l0_b:
  .zero 4096
page_a:
  .dword 0x1111
  .zero 4088
page_b:
  .dword 0x2222
  .zero 4088
