/*
 * Runs on the core testbench only: Spike traps every misaligned access.
 * Misaligned loads and stores in S-mode that cross the top of the lower
 * canonical half under Sv39 and Sv48 take a page fault with mtval at the
 * first byte of the upper page, 64 bits wide, and change nothing. Those
 * that wrap from the top of the address space into page 0 complete. Each
 * access sits behind two divides, so it issues long before the head.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define DATA      (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define FILL      0x5a5a5a5a5a5a5a5a
#define STORED    0x0102030405060708
#define SENTINEL  0x6b6b6b6b6b6b6b6b
#define SV39_EDGE 0x0000004000000000
#define SV48_EDGE 0x0000800000000000

/* table[index] points to the next table */
.macro POINT table, index, target
  la t0, \target
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  la t1, \table
  li t2, (\index * 8)
  add t1, t1, t2
  sd t0, 0(t1)
.endm

/* table[index] maps data page number */
.macro LEAF table, index, number
  la t0, pages
  li t1, (\number * 4096)
  add t0, t0, t1
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, DATA
  la t1, \table
  li t2, (\index * 8)
  add t1, t1, t2
  sd t0, 0(t1)
.endm

.macro USE_ROOT root, mode
  la t0, \root
  srli t0, t0, 12
  li t1, \mode
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
.endm

/* the access at address in S-mode behind the divides */
.macro ACCESS number, address, instruction
  CHECK \number
  li a0, \address
  li a1, STORED
  li a3, SENTINEL
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  LATE t3, zero
3:
  \instruction
  ecall
1:
.endm

.macro EXPECT_MTVAL value
  TRAP_FIELD t5, DGF_TRAP_MTVAL
  li t6, \value
  bne t5, t6, dgf_fail
.endm

/* fail unless the dword at the data page's offset holds value */
.macro EXPECT_PHYSICAL page, offset, value
  la t0, pages
  li t1, (\page * 4096 + \offset)
  add t0, t0, t1
  ld t0, 0(t0)
  li t1, \value
  bne t0, t1, dgf_fail
.endm

.macro EXPECT_RANGE_FAULT cause, edge
  EXPECT_MCAUSE \cause
  EXPECT_MEPC 3b
  EXPECT_MTVAL \edge
  EXPECT_PHYSICAL 0, 4088, FILL
  EXPECT a3, SENTINEL
.endm

.macro REFILL
  la t0, pages
  la t1, pages_end
  li t2, FILL
9:
  sd t2, 0(t0)
  addi t0, t0, 8
  bltu t0, t1, 9b
.endm

  .text
  .globl main
main:
  REFILL

  /* page 0 ends the lower half, page 1 ends the address space, page 2 is at 0 */
  LEAF low_l0, 511, 0
  POINT low_l1, 511, low_l0
  LEAF top_l0, 511, 1
  POINT top_l1, 511, top_l0
  LEAF zero_l0, 0, 2
  POINT zero_l1, 0, zero_l0

  POINT sv39_root, 255, low_l1
  POINT sv39_root, 511, top_l1
  POINT sv39_root, 0, zero_l1
  la t0, sv39_root
  li t1, GIGA_MAIN
  sd t1, 16(t0)

  POINT sv48_root, 255, sv48_low
  POINT sv48_low, 511, low_l1
  POINT sv48_root, 511, sv48_top
  POINT sv48_top, 511, top_l1
  POINT sv48_root, 0, sv48_zero
  POINT sv48_zero, 0, zero_l1
  POINT sv48_zero, 255, low_l1
  POINT sv48_zero, 256, zero_l1
  la t0, sv48_zero
  li t1, GIGA_MAIN
  sd t1, 16(t0)

  li t0, MSTATUS_SUM | MSTATUS_MXR
  csrc mstatus, t0

  USE_ROOT sv39_root, SATP_MODE_SV39
  ACCESS 1, SV39_EDGE - 4, "sd a1, 0(a0)"
  EXPECT_RANGE_FAULT CAUSE_STORE_PAGE, SV39_EDGE
  ACCESS 2, SV39_EDGE - 1, "sh a1, 0(a0)"
  EXPECT_RANGE_FAULT CAUSE_STORE_PAGE, SV39_EDGE
  ACCESS 3, SV39_EDGE - 6, "ld a3, 0(a0)"
  EXPECT_RANGE_FAULT CAUSE_LOAD_PAGE, SV39_EDGE
  ACCESS 4, SV39_EDGE - 2, "lw a3, 0(a0)"
  EXPECT_RANGE_FAULT CAUSE_LOAD_PAGE, SV39_EDGE

  /* under Sv39 the Sv48 edge is itself out of range */
  ACCESS 5, SV48_EDGE - 4, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_STORE_PAGE
  EXPECT_MTVAL SV48_EDGE - 4

  ACCESS 6, -4, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_PHYSICAL 1, 4088, 0x050607085a5a5a5a
  EXPECT_PHYSICAL 2, 0, 0x5a5a5a5a01020304
  ACCESS 7, -3, "ld a3, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a3, 0x5a01020304050607
  REFILL

  USE_ROOT sv48_root, SATP_MODE_SV48
  ACCESS 11, SV48_EDGE - 4, "sd a1, 0(a0)"
  EXPECT_RANGE_FAULT CAUSE_STORE_PAGE, SV48_EDGE
  ACCESS 12, SV48_EDGE - 3, "sw a1, 0(a0)"
  EXPECT_RANGE_FAULT CAUSE_STORE_PAGE, SV48_EDGE
  ACCESS 13, SV48_EDGE - 4, "ld a3, 0(a0)"
  EXPECT_RANGE_FAULT CAUSE_LOAD_PAGE, SV48_EDGE
  ACCESS 14, SV48_EDGE - 1, "lh a3, 0(a0)"
  EXPECT_RANGE_FAULT CAUSE_LOAD_PAGE, SV48_EDGE

  ACCESS 15, -2, "sw a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_PHYSICAL 1, 4088, 0x07085a5a5a5a5a5a
  EXPECT_PHYSICAL 2, 0, 0x5a5a5a5a5a5a0506
  ACCESS 16, -5, "ld a3, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a3, 0x5a050607085a5a5a
  REFILL

  /* under Sv48 the Sv39 edge is an ordinary page crossing */
  ACCESS 17, SV39_EDGE - 4, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT_PHYSICAL 0, 4088, 0x050607085a5a5a5a
  EXPECT_PHYSICAL 2, 0, 0x5a5a5a5a01020304

  csrw satp, zero
  sfence.vma
  PASS

  .bss
  .align 12
sv39_root:
  .zero 4096
sv48_root:
  .zero 4096
sv48_low:
  .zero 4096
sv48_top:
  .zero 4096
sv48_zero:
  .zero 4096
low_l1:
  .zero 4096
low_l0:
  .zero 4096
top_l1:
  .zero 4096
top_l0:
  .zero 4096
zero_l1:
  .zero 4096
zero_l0:
  .zero 4096
pages:
  .zero 3 * 4096
pages_end:
