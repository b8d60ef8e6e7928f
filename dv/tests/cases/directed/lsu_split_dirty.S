/*
 * Runs on the core testbench only: Spike traps every misaligned access.
 *
 * Doubleword stores cross a page boundary in S-mode under Sv39, into and
 * out of pages whose D bit is clear. A store that faults in either half
 * must leave the D bit of both pages clear and every byte unchanged, and a
 * store that completes sets both. Checks 5 and 6 first load from both
 * pages, so both TLB entries hold a writable page, and then clear W of one
 * leaf PTE in memory with no sfence.vma before the store. Setting a D bit
 * reads the PTE in memory, so the store must fault as the reference model
 * does. Every store waits behind two divides that it does not use.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define WINDOW    0x40000000
#define PAGE(n)   (WINDOW + (n) * 4096)
#define CLEAN     (PTE_V | PTE_R | PTE_W | PTE_A)
#define READ_ONLY (PTE_V | PTE_R | PTE_A)
#define FILL      0x5a5a5a5a5a5a5a5a
#define STORED    0x0102030405060708
#define SENTINEL  0x6b6b6b6b6b6b6b6b

.macro MAP index, flags
  la t0, pages
  li t1, \index * 4096
  add t0, t0, t1
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, \flags
  la t1, l0_table
  sd t0, (\index * 8)(t1)
.endm

.macro POINT table, index, target
  la t0, \target
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  la t1, \table
  sd t0, (\index * 8)(t1)
.endm

/* a doubleword store across the end of page lower, behind the divides */
.macro CROSSING_STORE number, lower
  CHECK \number
  li a0, PAGE(\lower + 1) - 4
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  LATE t3, zero
3:
  sd a1, 0(a0)
  ecall
1:
.endm

/*
 * The same after loads from both pages. The loads fill both TLB entries
 * with W set, then W of the leaf PTE of page stale is cleared in memory.
 * The fence only drains that store, and no sfence.vma follows.
 */
.macro STALE_STORE number, lower, stale
  CHECK \number
  li a0, PAGE(\lower + 1) - 4
  la a4, l0_table
  ld a5, (\stale * 8)(a4)
  andi a5, a5, ~PTE_W
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  li t0, PAGE(\lower)
  ld t1, 0(t0)
  li t0, PAGE(\lower + 1)
  ld t1, 0(t0)
  sd a5, (\stale * 8)(a4)
  fence rw, rw
  LATE t3, zero
3:
  sd a1, 0(a0)
  ecall
1:
.endm

/* fail unless the dword at the page's offset holds value */
.macro EXPECT_PHYSICAL page, offset, value
  la t0, pages
  li t1, (\page * 4096 + \offset)
  add t0, t0, t1
  ld t0, 0(t0)
  li t1, \value
  bne t0, t1, dgf_fail
.endm

/* fail unless the D bit of the page's leaf PTE is clear */
.macro EXPECT_CLEAN index
  la t0, l0_table
  ld t0, (\index * 8)(t0)
  andi t0, t0, PTE_D
  bnez t0, dgf_fail
.endm

.macro EXPECT_DIRTY index
  la t0, l0_table
  ld t0, (\index * 8)(t0)
  andi t0, t0, PTE_D
  beqz t0, dgf_fail
.endm

.macro EXPECT_FAULT tval, lower
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MEPC 3b
  TRAP_FIELD t5, DGF_TRAP_MTVAL
  li t6, \tval
  bne t5, t6, dgf_fail
  EXPECT_CLEAN \lower
  EXPECT_CLEAN (\lower + 1)
  EXPECT_PHYSICAL \lower, 4088, FILL
  EXPECT_PHYSICAL (\lower + 1), 0, FILL
.endm

  .text
  .globl main
main:
  la t0, pages
  la t1, pages_end
  li t2, FILL
1:
  sd t2, 0(t0)
  addi t0, t0, 8
  bltu t0, t1, 1b

  /* every leaf has A set, and no leaf has D set */
  MAP 0, CLEAN
  MAP 1, CLEAN
  MAP 2, READ_ONLY
  MAP 3, CLEAN
  MAP 4, CLEAN
  MAP 5, READ_ONLY
  MAP 6, CLEAN
  MAP 7, CLEAN & ~PTE_V
  MAP 8, CLEAN
  MAP 9, CLEAN
  MAP 10, CLEAN
  MAP 11, CLEAN
  POINT l1_table, 0, l0_table
  POINT root_table, 1, l1_table
  la t0, root_table
  li t1, GIGA_MAIN
  sd t1, 16(t0)

  li t0, MSTATUS_SUM | MSTATUS_MXR
  csrc mstatus, t0
  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  li a1, STORED

  /* both pages writable: both become dirty */
  CROSSING_STORE 1, 0
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_DIRTY 0
  EXPECT_DIRTY 1
  EXPECT_PHYSICAL 0, 4088, 0x050607085a5a5a5a
  EXPECT_PHYSICAL 1, 0, 0x5a5a5a5a01020304

  /* the lower half faults */
  CROSSING_STORE 2, 2
  EXPECT_FAULT PAGE(3) - 4, 2

  /* the upper half faults on a read-only page, then on an invalid one */
  CROSSING_STORE 3, 4
  EXPECT_FAULT PAGE(5), 4
  CROSSING_STORE 4, 6
  EXPECT_FAULT PAGE(7), 6

  /* the upper PTE loses W in memory, then the lower one */
  STALE_STORE 5, 8, 9
  EXPECT_FAULT PAGE(9), 8
  STALE_STORE 6, 10, 10
  EXPECT_FAULT PAGE(11) - 4, 10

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
pages:
  .zero 12 * 4096
pages_end:
