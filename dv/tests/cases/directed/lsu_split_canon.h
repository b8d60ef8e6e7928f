/*
 * Body of the lsu_split_canon_* programs, which define SPLIT_PRIV (PRV_S or
 * PRV_U) and SPLIT_SV48 (0 for Sv39, 1 for Sv48) first.
 *
 * Loads and stores cross the canonical boundaries of the mode: out of the
 * top page of the lower half, into the bottom page of the upper half, and
 * from the top page of the address space to page zero. Four pages are
 * mapped with every permission: the top of the lower half (TOP_LOW), the
 * bottom of the upper half (BOTTOM_HIGH), the top of the address space
 * (TOP_ALL) and page zero. TOP_LOW and BOTTOM_HIGH are each other's image
 * when an address is cut to the width of the mode, so an upper half formed
 * in too few bits lands in a mapped page and is caught. A crossing out of
 * the lower half faults with mtval the first byte past it, a crossing into
 * the upper half faults with its own address, and no byte changes on any
 * page. The wrap to zero is legal. TOP_ALL and page zero have A clear
 * until the wrap, so a lookup of either page by an access that faults
 * shows.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#if SPLIT_PRIV == PRV_U
#define USER_PAGE   PTE_U
#define CAUSE_ECALL CAUSE_ECALL_U
#else
#define USER_PAGE   0
#define CAUSE_ECALL CAUSE_ECALL_S
#endif

#if SPLIT_SV48
#define SPLIT_SATP  SATP_MODE_SV48
#define TOP_LOW     0x00007ffffffff000
#define BOTTOM_HIGH 0xffff800000000000
#else
#define SPLIT_SATP  SATP_MODE_SV39
#define TOP_LOW     0x0000003ffffff000
#define BOTTOM_HIGH 0xffffffc000000000
#endif
#define TOP_ALL     0xfffffffffffff000
#define PAST_LOW    (TOP_LOW + 4096)

#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D | USER_PAGE)
#define LEAF      (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D | USER_PAGE)
#define UNUSED    (PTE_V | PTE_R | PTE_W | USER_PAGE)
#define FILL      0x5a5a5a5a5a5a5a5a
#define STORED    0x0102030405060708
#define SENTINEL  0x6b6b6b6b6b6b6b6b

/* frame numbers in pages */
#define FRAME_TOP_LOW     0
#define FRAME_BOTTOM_HIGH 1
#define FRAME_TOP_ALL     2
#define FRAME_ZERO        3

.macro POINT table, index, target
  la t0, \target
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  la t1, \table
  li t2, \index * 8
  add t1, t1, t2
  sd t0, 0(t1)
.endm

.macro LEAF_PTE table, index, frame, flags
  la t0, frames
  li t1, \frame * 4096
  add t0, t0, t1
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, \flags
  la t1, \table
  li t2, \index * 8
  add t1, t1, t2
  sd t0, 0(t1)
.endm

/* the access at address behind the divides */
.macro SPLIT_ACCESS number, address, instruction
  CHECK \number
  li a0, \address
  li a3, SENTINEL
  EXPECT_TRAP 1f
  ENTER_MODE SPLIT_PRIV, 2f
2:
  LATE t3, zero
3:
  \instruction
  ecall
1:
.endm

/* fail if the walker has set the A bit of the leaf */
.macro EXPECT_NOT_ACCESSED table, index
  la t0, \table
  li t1, \index * 8
  add t0, t0, t1
  ld t0, 0(t0)
  andi t0, t0, PTE_A
  bnez t0, dgf_fail
.endm

/* fail unless the dword at the frame's offset holds value */
.macro EXPECT_PHYSICAL frame, offset, value
  la t0, frames
  li t1, (\frame * 4096 + \offset)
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

/* the edges of every frame still hold the fill */
.macro EXPECT_UNTOUCHED
  EXPECT_PHYSICAL FRAME_TOP_LOW, 0, FILL
  EXPECT_PHYSICAL FRAME_TOP_LOW, 4088, FILL
  EXPECT_PHYSICAL FRAME_BOTTOM_HIGH, 0, FILL
  EXPECT_PHYSICAL FRAME_BOTTOM_HIGH, 4088, FILL
  EXPECT_PHYSICAL FRAME_TOP_ALL, 0, FILL
  EXPECT_PHYSICAL FRAME_TOP_ALL, 4088, FILL
  EXPECT_PHYSICAL FRAME_ZERO, 0, FILL
  EXPECT_PHYSICAL FRAME_ZERO, 4088, FILL
.endm

.macro EXPECT_FAULT cause, tval
  EXPECT_MCAUSE \cause
  EXPECT_MEPC 3b
  EXPECT_MTVAL \tval
  EXPECT_UNTOUCHED
  EXPECT a3, SENTINEL
.endm

.macro REFILL
  la t0, frames
  la t1, frames_end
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

#if SPLIT_SV48
  POINT root_table, 255, low_2
  POINT low_2, 511, low_1
  POINT low_1, 511, low_0
  LEAF_PTE low_0, 511, FRAME_TOP_LOW, LEAF
  POINT root_table, 256, high_2
  POINT high_2, 0, high_1
  POINT high_1, 0, high_0
  LEAF_PTE high_0, 0, FRAME_BOTTOM_HIGH, LEAF
  POINT root_table, 511, top_2
  POINT top_2, 511, top_1
  POINT top_1, 511, top_0
  LEAF_PTE top_0, 511, FRAME_TOP_ALL, UNUSED
  POINT root_table, 0, zero_2
  POINT zero_2, 0, zero_1
  POINT zero_1, 0, zero_0
  LEAF_PTE zero_0, 0, FRAME_ZERO, UNUSED
  la t0, zero_2
#else
  POINT root_table, 255, low_1
  POINT low_1, 511, low_0
  LEAF_PTE low_0, 511, FRAME_TOP_LOW, LEAF
  POINT root_table, 256, high_1
  POINT high_1, 0, high_0
  LEAF_PTE high_0, 0, FRAME_BOTTOM_HIGH, LEAF
  POINT root_table, 511, top_1
  POINT top_1, 511, top_0
  LEAF_PTE top_0, 511, FRAME_TOP_ALL, UNUSED
  POINT root_table, 0, zero_1
  POINT zero_1, 0, zero_0
  LEAF_PTE zero_0, 0, FRAME_ZERO, UNUSED
  la t0, root_table
#endif
  /* code and data stay at their physical addresses */
  li t1, GIGA_MAIN
  sd t1, 16(t0)

  li t0, MSTATUS_SUM | MSTATUS_MXR
  csrc mstatus, t0
  la t0, root_table
  srli t0, t0, 12
  li t1, SPLIT_SATP
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  li a1, STORED
  fmv.d.x fa1, a1

  /* out of the top of the lower half */
  SPLIT_ACCESS 1, PAST_LOW - 4, "sd a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, PAST_LOW
  SPLIT_ACCESS 2, PAST_LOW - 1, "sh a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, PAST_LOW
  SPLIT_ACCESS 3, PAST_LOW - 3, "fsd fa1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, PAST_LOW
  SPLIT_ACCESS 4, PAST_LOW - 6, "ld a3, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE, PAST_LOW
  SPLIT_ACCESS 5, PAST_LOW - 2, "lw a3, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE, PAST_LOW

  /* into the bottom of the upper half */
  SPLIT_ACCESS 6, BOTTOM_HIGH - 4, "sd a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, BOTTOM_HIGH - 4
  SPLIT_ACCESS 7, BOTTOM_HIGH - 1, "sw a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, BOTTOM_HIGH - 1
  SPLIT_ACCESS 8, BOTTOM_HIGH - 5, "ld a3, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE, BOTTOM_HIGH - 5
  SPLIT_ACCESS 9, BOTTOM_HIGH - 1, "lh a3, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE, BOTTOM_HIGH - 1

  /* the last doubleword of each half, which does not cross */
  SPLIT_ACCESS 10, PAST_LOW - 8, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL
  EXPECT_PHYSICAL FRAME_TOP_LOW, 4088, STORED
  SPLIT_ACCESS 11, BOTTOM_HIGH, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL
  EXPECT_PHYSICAL FRAME_BOTTOM_HIGH, 0, STORED
  REFILL

  /* no access so far may have looked up the top page or page zero */
  CHECK 12
  EXPECT_NOT_ACCESSED top_0, 511
  EXPECT_NOT_ACCESSED zero_0, 0

  /* from the top of the address space to zero */
  SPLIT_ACCESS 13, TOP_ALL + 4092, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL
  EXPECT_PHYSICAL FRAME_TOP_ALL, 4088, 0x050607085a5a5a5a
  EXPECT_PHYSICAL FRAME_ZERO, 0, 0x5a5a5a5a01020304
  SPLIT_ACCESS 14, TOP_ALL + 4092, "ld a3, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL
  EXPECT a3, STORED
  SPLIT_ACCESS 15, TOP_ALL + 4095, "sh a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL
  EXPECT_PHYSICAL FRAME_TOP_ALL, 4088, 0x080607085a5a5a5a
  EXPECT_PHYSICAL FRAME_ZERO, 0, 0x5a5a5a5a01020307
  SPLIT_ACCESS 16, TOP_ALL + 4093, "lw a3, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL
  EXPECT a3, 0x0000000007080607
  fmv.d.x fa3, zero
  SPLIT_ACCESS 17, TOP_ALL + 4089, "fld fa3, 0(a0)"
  fmv.x.d a3, fa3
  EXPECT_MCAUSE CAUSE_ECALL
  EXPECT a3, 0x07080607085a5a5a

  csrw satp, zero
  sfence.vma
  PASS

  .bss
  .align 12
root_table:
  .zero 4096
low_1:
  .zero 4096
low_0:
  .zero 4096
high_1:
  .zero 4096
high_0:
  .zero 4096
top_1:
  .zero 4096
top_0:
  .zero 4096
zero_1:
  .zero 4096
zero_0:
  .zero 4096
#if SPLIT_SV48
low_2:
  .zero 4096
high_2:
  .zero 4096
top_2:
  .zero 4096
zero_2:
  .zero 4096
#endif
frames:
  .zero 4 * 4096
frames_end:
