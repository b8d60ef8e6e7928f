#include "dgf_test.h"

#define ROOT_GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define USER_WINDOW    0x40000000

  .text
  .globl main
main:
  /* mret leaves MPP at U */
  CHECK 1
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11)
  csrs mstatus, t0
  EXPECT_TRAP 1f
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_M
  TRAP_FIELD t0, DGF_TRAP_MSTATUS
  li t1, MSTATUS_MPP
  and t0, t0, t1
  EXPECT t0, MSTATUS_MPP
  csrr t0, mstatus
  and t0, t0, t1
  EXPECT t0, 0

  /* Sv39 with main memory as a gigapage and a user page at 1 GiB */
  la t0, root_table
  li t1, ROOT_GIGA_MAIN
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
  ori t1, t1, PTE_V | PTE_U | PTE_R | PTE_W | PTE_A | PTE_D
  sd t1, 0(t0)
  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  /* with MPRV set, a trap taken and returned in M-mode leaves later loads in U-mode */
  CHECK 2
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
  li a0, USER_WINDOW
  EXPECT_TRAP 2f
  ld a1, 0(a0)
  FAIL
2:
  ld a1, 8(a0)
  csrr t0, mstatus
  li t1, MSTATUS_MPRV
  csrc mstatus, t1
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT a1, 0x5555aaaa5555aaaa
  li t1, MSTATUS_MPRV
  and t1, t0, t1
  beqz t1, dgf_fail
  li t1, MSTATUS_MPP
  and t0, t0, t1
  EXPECT t0, 0

  /* MPP written as U, with the user page cold and then warm in the DTLB */
  CHECK 3
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  sfence.vma
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  ld a1, 8(a0)
  ld a2, 0(a0)
  csrc mstatus, t0
  EXPECT a1, 0x5555aaaa5555aaaa
  EXPECT a2, 0x1234

  /* warm from S-level with SUM, then as U-level */
  CHECK 4
  sfence.vma
  li t0, (PRV_S << 11) | MSTATUS_SUM | MSTATUS_MPRV
  csrs mstatus, t0
  ld a1, 0(a0)
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  ld a2, 8(a0)
  li t0, MSTATUS_MPRV | MSTATUS_SUM
  csrc mstatus, t0
  EXPECT a1, 0x1234
  EXPECT a2, 0x5555aaaa5555aaaa

  /* warm from S-level with SUM, then U-level after a trap */
  CHECK 5
  sfence.vma
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_SUM | MSTATUS_MPRV
  csrs mstatus, t0
  ld a1, 0(a0)
  li t0, MSTATUS_SUM
  csrc mstatus, t0
  EXPECT_TRAP 5f
  ld a2, 0(a0)
  FAIL
5:
  ld a2, 8(a0)
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT a1, 0x1234
  EXPECT a2, 0x5555aaaa5555aaaa

  /* a walk that faults at S-level, then U-level after the trap */
  CHECK 6
  li t0, MSTATUS_MPP | MSTATUS_SUM
  csrc mstatus, t0
  sfence.vma
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
  EXPECT_TRAP 6f
  ld a1, 0(a0)
  FAIL
6:
  ld a2, 8(a0)
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT a2, 0x5555aaaa5555aaaa

  /* a walk that faults at S-level, then S-level with SUM */
  CHECK 7
  sfence.vma
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
  EXPECT_TRAP 7f
  ld a1, 0(a0)
  FAIL
7:
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_SUM
  csrs mstatus, t0
  ld a2, 8(a0)
  li t0, MSTATUS_MPRV | MSTATUS_SUM
  csrc mstatus, t0
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT a2, 0x5555aaaa5555aaaa

  /* mret from M-mode to M-mode with MPRV set, and no trap before it */
  CHECK 8
  li t0, MSTATUS_MPP | MSTATUS_MPRV
  csrs mstatus, t0
  la t0, 8f
  csrw mepc, t0
  mret
8:
  ld a2, 8(a0)
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  EXPECT a2, 0x5555aaaa5555aaaa

  /* a trap into M-mode and an mret with MPRV clear in between */
  CHECK 9
  la t0, skip_vector
  csrw mtvec, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, (PRV_S << 11)
  csrs mstatus, t0
  ecall
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  ld a2, 8(a0)
  csrc mstatus, t0
  EXPECT a2, 0x5555aaaa5555aaaa

  /* the same through a vector that writes no mstatus field before mret */
  CHECK 10
  la t0, skip_vector
  csrw mtvec, t0
  li t0, MSTATUS_MPP | MSTATUS_SUM
  csrc mstatus, t0
  sfence.vma
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
  ld a1, 0(a0)
  ld a2, 8(a0)
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  EXPECT a2, 0x5555aaaa5555aaaa
  csrr t0, mcause
  EXPECT t0, CAUSE_LOAD_PAGE

  /* and with PMP giving the user page read and execute only */
  CHECK 11
  la t0, user_page
  srli t0, t0, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr0, t0
  li t0, 0x1f1d
  csrw pmpcfg0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, MSTATUS_MPP | MSTATUS_SUM
  csrc mstatus, t0
  li t0, (PRV_S << 11) | MSTATUS_MPRV
  csrs mstatus, t0
  ld a1, 0(a0)
  ld a2, 8(a0)
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  EXPECT a2, 0x5555aaaa5555aaaa
  csrr t0, mcause
  EXPECT t0, CAUSE_LOAD_PAGE
  li t0, 0x1f
  csrw pmpcfg0, t0
  la t0, dgf_trap_entry
  csrw mtvec, t0
  PASS

/* skips the faulting instruction and returns with mret alone */
  .align 2
skip_vector:
  csrw mscratch, t0
  csrr t0, mepc
  addi t0, t0, 2
  lhu t1, -2(t0)
  andi t1, t1, 3
  addi t1, t1, -3
  bnez t1, 1f
  addi t0, t0, 2
1:
  csrw mepc, t0
  csrr t0, mscratch
  mret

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
  .dword 0x5555aaaa5555aaaa
  .zero 4080
