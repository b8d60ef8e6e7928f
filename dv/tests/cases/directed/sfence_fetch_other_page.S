#include "dgf_test.h"

/*
 * S-mode under Sv39 calls code through virtual page 0x80020000 from its own
 * page 0x80001000. M-mode moves that page from 0x80030000 to 0x80031000, and
 * S-mode flushes it by address and calls it again, so the ITLB sees a fetch
 * of the calling page, which stays mapped, right after the flush. A load
 * page 0x80021000 is then moved and flushed the same way, for the DTLB.
 */

#define CALL_VA       0x80020000
#define DATA_VA       0x80021000
#define CALL_INDEX    ((CALL_VA >> 12) & 0x1ff)
#define DATA_INDEX    ((DATA_VA >> 12) & 0x1ff)
#define IDENTITY_LEAF (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define CODE_LEAF     (PTE_V | PTE_R | PTE_X | PTE_A)
#define DATA_LEAF     (PTE_V | PTE_R | PTE_A)
#define VALUE_OLD     0x0123456789abcdef
#define VALUE_NEW     0x7654321076543210

/* leaf of the page at label into the entry index of l0_table */
.macro LEAF index, label, flags
  la t0, \label
  srli t0, t0, 2
  ori t0, t0, \flags
  la t1, l0_table
  sd t0, (\index * 8)(t1)
.endm

.macro POINTER table, index, next
  la t0, \next
  srli t0, t0, 2
  ori t0, t0, PTE_V
  la t1, \table
  sd t0, (\index * 8)(t1)
.endm

  .option norvc
  .option norelax
  .text
  .balign 4096
  .globl main
main:
  /* the layout that the case needs */
  CHECK 1
  la t0, main
  EXPECT t0, 0x80001000
  la t0, code_old
  EXPECT t0, 0x80030000
  la t0, code_new
  EXPECT t0, 0x80031000

  /* the first 2 MiB of main memory mapped to itself, 4 KiB a page */
  la t0, l0_table
  li t1, ((DGF_MAIN_BASE >> 12) << 10) | IDENTITY_LEAF
  li t2, 512
  li t3, 1 << 10
1:
  sd t1, 0(t0)
  addi t0, t0, 8
  add t1, t1, t3
  addi t2, t2, -1
  bnez t2, 1b
  LEAF CALL_INDEX, code_old, CODE_LEAF
  LEAF DATA_INDEX, data_old, DATA_LEAF
  POINTER l1_table, 0, l0_table
  POINTER root_table, 2, l1_table

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  /* two calls through the old mapping */
  CHECK 2
  li a0, 0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li s2, CALL_VA
  jalr ra, 0(s2)
  jalr ra, 0(s2)
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a0, 2

  /* the page moved in M-mode, flushed by address in S-mode */
  CHECK 3
  LEAF CALL_INDEX, code_new, CODE_LEAF
  fence
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  sfence.vma s2, x0
  jalr ra, 0(s2)
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a0, 102

  /* the same for a load page, with a load of an unflushed page behind it */
  CHECK 4
  la s4, data_new
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li s3, DATA_VA
  ld a1, 0(s3)
  ld a2, 0(s4)
  ld a1, 0(s3)
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_OLD
  EXPECT a2, VALUE_NEW

  CHECK 5
  LEAF DATA_INDEX, data_new, DATA_LEAF
  fence
  li a2, 0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  sfence.vma s3, x0
  ld a2, 0(s4)
  ld a1, 0(s3)
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_NEW
  EXPECT a2, VALUE_NEW
  PASS

  /* the two pages behind CALL_VA */
  .org 0x2f000
code_old:
  addi a0, a0, 1
  jalr x0, 0(ra)
  .org 0x30000
code_new:
  addi a0, a0, 100
  jalr x0, 0(ra)

  .data
  .balign 4096
data_old:
  .dword VALUE_OLD
  .balign 4096
data_new:
  .dword VALUE_NEW

  .bss
  .balign 4096
root_table:
  .zero 4096
l1_table:
  .zero 4096
l0_table:
  .zero 4096
