/*
 * Runs on the core testbench only: Spike traps every misaligned access,
 * while the core splits it and checks both halves.
 *
 * A misaligned store that crosses from a writable page into a read-only
 * one, and the reverse, in S-mode under Sv39. The whole store faults with
 * a store page fault, no byte is written on either page, and stval holds
 * the first byte of the second page when only the second half faults, or
 * the store's own address when the first half faults. A younger load of
 * the second page's bytes follows the store at once. Checks 6 to 13 put two
 * divides ahead of the store, so it issues long before it reaches the
 * head.
 */
#include "dgf_test.h"
#include "lsu_order.h"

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

/* store at address in S-mode, then load the start of the next page */
.macro S_STORE number, address, instruction
  CHECK \number
  li a0, \address
  li a2, (\address + 4096) & ~4095
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  \instruction
  ld a3, 0(a2)
  ecall
1:
.endm

/* the same behind two divides that hold the head */
.macro S_STORE_LATE number, address, instruction
  CHECK \number
  li a0, \address
  li a2, (\address + 4096) & ~4095
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  LATE t3, zero
3:
  \instruction
  ld a3, 0(a2)
  ld a4, -8(a2)
  ecall
1:
.endm

.macro EXPECT_PHYSICAL label, offset, value
  la t0, \label
  li t1, \offset
  add t0, t0, t1
  ld t0, 0(t0)
  li t1, \value
  bne t0, t1, dgf_fail
.endm

.macro EXPECT_MTVAL value
  TRAP_FIELD t5, DGF_TRAP_MTVAL
  li t6, \value
  bne t5, t6, dgf_fail
.endm

  .text
  .globl main
main:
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
  MAP 3, page_a, LEAF | PTE_R | PTE_W

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  li a1, STORED

  /* second half faults */
  S_STORE 1, PAGE(1) - 3, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MEPC 2b
  EXPECT_MTVAL PAGE(1)
  EXPECT_PHYSICAL page_a, 4088, FILL
  EXPECT_PHYSICAL page_b, 0, FILL

  S_STORE 2, PAGE(1) - 2, "sw a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MTVAL PAGE(1)
  EXPECT_PHYSICAL page_a, 4088, FILL
  EXPECT_PHYSICAL page_b, 0, FILL

  /* first half faults */
  S_STORE 3, PAGE(2) - 5, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MEPC 2b
  EXPECT_MTVAL PAGE(2) - 5
  EXPECT_PHYSICAL page_b, 4088, FILL
  EXPECT_PHYSICAL page_c, 0, FILL

  /* both halves writable, then the same bytes read back */
  S_STORE 4, PAGE(1) - 1, "sh a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MTVAL PAGE(1)
  EXPECT_PHYSICAL page_a, 4088, FILL
  EXPECT_PHYSICAL page_b, 0, FILL

  S_STORE 5, PAGE(3) - 6, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_PHYSICAL page_c, 4088, 0x0304050607085a5a
  EXPECT_PHYSICAL page_a, 0, 0x5a5a5a5a5a5a0102
  EXPECT a3, 0x5a5a5a5a5a5a0102

  /* issued behind the divides, the second half faults */
  S_STORE_LATE 6, PAGE(1) - 3, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MEPC 3b
  EXPECT_MTVAL PAGE(1)
  EXPECT_PHYSICAL page_a, 4088, FILL
  EXPECT_PHYSICAL page_b, 0, FILL

  S_STORE_LATE 7, PAGE(1) - 7, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MTVAL PAGE(1)
  EXPECT_PHYSICAL page_a, 4088, FILL
  EXPECT_PHYSICAL page_b, 0, FILL

  S_STORE_LATE 8, PAGE(1) - 1, "sw a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MTVAL PAGE(1)
  EXPECT_PHYSICAL page_a, 4088, FILL
  EXPECT_PHYSICAL page_b, 0, FILL

  S_STORE_LATE 9, PAGE(1) - 1, "sh a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MTVAL PAGE(1)
  EXPECT_PHYSICAL page_a, 4088, FILL
  EXPECT_PHYSICAL page_b, 0, FILL

  fmv.d.x fa1, a1
  S_STORE_LATE 10, PAGE(1) - 4, "fsd fa1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MTVAL PAGE(1)
  EXPECT_PHYSICAL page_a, 4088, FILL
  EXPECT_PHYSICAL page_b, 0, FILL

  /* the first half faults */
  S_STORE_LATE 11, PAGE(2) - 3, "sw a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MEPC 3b
  EXPECT_MTVAL PAGE(2) - 3
  EXPECT_PHYSICAL page_b, 4088, FILL
  EXPECT_PHYSICAL page_c, 0, FILL

  S_STORE_LATE 12, PAGE(2) - 1, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MTVAL PAGE(2) - 1
  EXPECT_PHYSICAL page_b, 4088, FILL
  EXPECT_PHYSICAL page_c, 0, FILL

  /* both halves writable, issued behind the divides */
  S_STORE_LATE 13, PAGE(3) - 5, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_PHYSICAL page_c, 4088, 0x0405060708085a5a
  EXPECT_PHYSICAL page_a, 0, 0x5a5a5a5a5a010203
  EXPECT a3, 0x5a5a5a5a5a010203
  EXPECT a4, 0x0405060708085a5a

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
