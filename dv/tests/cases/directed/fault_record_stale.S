#include "dgf_test.h"

#define GIGA_MAIN   (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define USER_PAGE   0x40000000
#define EXEC_PAGE   0x40001000
#define USER_VALUE  0x5555aaaa5555aaaa
#define EXEC_VALUE  0x0123456789abcdef

/*
 * A load faults while a younger load of the same page is in flight, and a
 * later load of that page must be checked against the privilege, SUM and MXR
 * of its own time.
 */

/* run the two loads in mode at a0 and come back in M-mode on the fault */
.macro FAULT_PAIR mode
  EXPECT_TRAP 1f
  ENTER_MODE \mode, 2f
2:
  ld a1, 0(a0)
  ld a2, 8(a0)
  ecall
1:
.endm

/* run one load in mode at a0 and come back in M-mode by ecall */
.macro LOAD_AGAIN mode
  li a2, 0
  EXPECT_TRAP 1f
  ENTER_MODE \mode, 2f
2:
  ld a2, 8(a0)
  ecall
1:
.endm

  .text
  .globl main
main:
  la t0, root_table
  li t1, GIGA_MAIN
  sd t1, 16(t0)
  la t1, l1_table
  srli t1, t1, 2
  ori t1, t1, PTE_V
  sd t1, 8(t0)
  la t0, l1_table
  la t1, l0_table
  srli t1, t1, 2
  ori t1, t1, PTE_V
  sd t1, 0(t0)
  la t0, l0_table
  la t1, user_page
  srli t1, t1, 2
  ori t1, t1, PTE_V | PTE_U | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  sd t1, 0(t0)
  la t1, exec_page
  srli t1, t1, 2
  ori t1, t1, PTE_V | PTE_X | PTE_A
  sd t1, 8(t0)

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  /* S-level without SUM, then with SUM */
  CHECK 1
  li a0, USER_PAGE
  FAULT_PAIR PRV_S
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  li t0, MSTATUS_SUM
  csrs mstatus, t0
  LOAD_AGAIN PRV_S
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a2, USER_VALUE
  li t0, MSTATUS_SUM
  csrc mstatus, t0

  /* an execute-only page without MXR, then with MXR */
  CHECK 2
  li a0, EXEC_PAGE
  FAULT_PAIR PRV_S
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  li t0, MSTATUS_MXR
  csrs mstatus, t0
  LOAD_AGAIN PRV_S
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a2, EXEC_VALUE
  li t0, MSTATUS_MXR
  csrc mstatus, t0

  /* S-level without SUM, then M-mode with MPRV at U-level */
  CHECK 3
  li a0, USER_PAGE
  FAULT_PAIR PRV_S
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  ld a2, 8(a0)
  csrc mstatus, t0
  EXPECT a2, USER_VALUE
  PASS

  .data
  .align 12
root_table:
  .zero 4096
l1_table:
  .zero 4096
l0_table:
  .zero 4096
user_page:
  .dword 0x1234
  .dword USER_VALUE
  .zero 4080
exec_page:
  .dword 0x5678
  .dword EXEC_VALUE
  .zero 4080
