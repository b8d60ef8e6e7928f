#include "dgf_test.h"

#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define CODE_VA   0x40000000
#define LEAF_X    (PTE_V | PTE_R | PTE_X | PTE_A)

/*
 * Under Sv48, one virtual code page is backed by code_a or code_b, by the
 * choice of satp or by a PTE rewritten in place. Each jump to it follows the
 * change at once and must run the code behind the new mapping.
 */

.macro POINTER table, index, next
  la t0, \next
  srli t0, t0, 2
  ori t0, t0, PTE_V
  la t1, \table
  sd t0, (\index * 8)(t1)
.endm

.macro LEAF table, index, label
  la t0, \label
  srli t0, t0, 2
  ori t0, t0, LEAF_X
  la t1, \table
  sd t0, (\index * 8)(t1)
.endm

/* call the code page at offset, expecting value in a0 */
.macro CALL_CODE offset, value
  li a0, 0
  li t3, CODE_VA + \offset
  jalr t3
  li t6, \value
  bne a0, t6, 9f
.endm

  .text
  .globl main
main:
  li t1, GIGA_MAIN
  la t0, l2_a
  sd t1, 16(t0)
  la t0, l2_b
  sd t1, 16(t0)
  POINTER root_a, 0, l2_a
  POINTER root_b, 0, l2_b
  POINTER l2_a, 1, l1_a
  POINTER l2_b, 1, l1_b
  POINTER l1_a, 0, l0_a
  POINTER l1_b, 0, l0_b
  LEAF l0_a, 0, code_a
  LEAF l0_b, 0, code_b

  la s2, root_a
  srli s2, s2, 12
  li t0, SATP_MODE_SV48
  or s2, s2, t0
  la s3, root_b
  srli s3, s3, 12
  or s3, s3, t0
  csrw satp, s2
  sfence.vma

  /* satp switched in S-mode, each jump right behind it */
  CHECK 1
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li s4, 12
3:
  csrw satp, s2
  CALL_CODE 0, 1
  CALL_CODE 10, 3
  csrw satp, s3
  CALL_CODE 0, 2
  CALL_CODE 10, 4
  addi s4, s4, -1
  bnez s4, 3b
  li a0, 0
  ecall
9:
  li a0, 0x100
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  bnez a0, dgf_fail

  /* the PTE rewritten in S-mode, then sfence.vma by address or in full */
  CHECK 2
  la s5, l0_a
  la s6, code_a
  srli s6, s6, 2
  ori s6, s6, LEAF_X
  la s7, code_b
  srli s7, s7, 2
  ori s7, s7, LEAF_X
  li s8, CODE_VA
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  csrw satp, s2
  li s4, 12
3:
  sd s7, 0(s5)
  sfence.vma s8
  CALL_CODE 0, 2
  sd s6, 0(s5)
  sfence.vma
  CALL_CODE 10, 3
  addi s4, s4, -1
  bnez s4, 3b
  li a0, 0
  ecall
9:
  li a0, 0x100
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  bnez a0, dgf_fail
  PASS

  /* two entry points a page, at byte 0 and at byte 10 */
  .section .text.code, "ax", @progbits
  .option push
  .option norvc
  .align 12
code_a:
  li a0, 1
  ret
  .2byte 0
  li a0, 3
  ret
  .align 12
code_b:
  li a0, 2
  ret
  .2byte 0
  li a0, 4
  ret
  .option pop

  .data
  .align 12
root_a:
  .zero 4096
root_b:
  .zero 4096
l2_a:
  .zero 4096
l2_b:
  .zero 4096
l1_a:
  .zero 4096
l1_b:
  .zero 4096
l0_a:
  .zero 4096
l0_b:
  .zero 4096
