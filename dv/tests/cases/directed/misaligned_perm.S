/*
 * Runs on the core testbench only: Spike traps every misaligned access,
 * while the core splits it and checks both halves.
 */
#include "dgf_test.h"

#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define WINDOW    0x40000000
#define PAGE(n)   (WINDOW + (n) * 4096)
#define LEAF      (PTE_V | PTE_A | PTE_D)
#define FILL      0x5a5a5a5a5a5a5a5a
#define STORED    0x0102030405060708

.macro MAP index, label, flags
  la t0, \label
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, \flags
  la t1, l0_table
  sd t0, (\index * 8)(t1)
.endm

.macro S_ACCESS number, address, instruction
  CHECK \number
  li a0, \address
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  \instruction
  ecall
1:
.endm

/* fail unless the doubleword at offset of physical page label holds value */
.macro EXPECT_PHYSICAL label, offset, value
  la t0, \label
  li t1, \offset
  add t0, t0, t1
  ld t0, 0(t0)
  li t1, \value
  bne t0, t1, dgf_fail
.endm

  .text
  .globl main
main:
  /* every page starts filled */
  la t0, page_a
  la t1, page_end
  li t2, FILL
1:
  sd t2, 0(t0)
  addi t0, t0, 8
  bltu t0, t1, 1b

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

  MAP 0, page_a, LEAF | PTE_R | PTE_W
  MAP 1, page_b, LEAF | PTE_R
  MAP 2, page_c, LEAF | PTE_R | PTE_W
  MAP 5, page_c, LEAF | PTE_R | PTE_W
  MAP 6, page_a, LEAF | PTE_R | PTE_W

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  li a1, STORED

  /* writable into read-only: nothing written */
  S_ACCESS 1, PAGE(1) - 4, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MEPC 2b
  EXPECT_PHYSICAL page_a, 4088, FILL
  EXPECT_PHYSICAL page_b, 0, FILL

  /* read-only into writable */
  S_ACCESS 2, PAGE(2) - 2, "sw a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MEPC 2b
  EXPECT_PHYSICAL page_b, 4088, FILL
  EXPECT_PHYSICAL page_c, 0, FILL

  /* writable into an invalid entry */
  S_ACCESS 3, PAGE(3) - 1, "sh a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MEPC 2b
  EXPECT_PHYSICAL page_c, 4088, FILL

  S_ACCESS 4, PAGE(3) - 5, "fsd fa1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_PHYSICAL page_c, 4088, FILL

  /* a load into an invalid entry leaves its destination alone */
  li a2, 0x77
  S_ACCESS 5, PAGE(3) - 6, "ld a2, 0(a0)"
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  EXPECT_MEPC 2b
  EXPECT a2, 0x77

  /* both halves writable, in physical pages that are not adjacent */
  S_ACCESS 6, PAGE(6) - 3, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_PHYSICAL page_c, 4088, 0x0607085a5a5a5a5a
  EXPECT_PHYSICAL page_a, 0, 0x5a5a5a0102030405

  S_ACCESS 7, PAGE(6) - 3, "ld a2, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a2, STORED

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
page_a:
  .zero 4096
page_b:
  .zero 4096
page_c:
  .zero 4096
page_end:
