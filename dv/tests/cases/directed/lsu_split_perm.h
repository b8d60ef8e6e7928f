/*
 * Body of the lsu_split_perm_* programs, which define SPLIT_PRIV (PRV_S or
 * PRV_U) and SPLIT_SV48 (0 for Sv39, 1 for Sv48) first.
 *
 * Misaligned stores and loads cross between a page that the mode may use
 * and one that it may not: read-only for stores, invalid, or a page of the
 * other privilege (a supervisor page in U-mode, a user page in S-mode with
 * SUM clear). Each access sits behind two divides that it does not use, so
 * both halves issue in the pipes long before it reaches the head. The whole
 * access takes a page fault with its own pc, mtval holds the first byte of
 * the upper page when only the upper half faults and the access address
 * otherwise, no byte changes on either page, and a load leaves its
 * destination alone.
 */
#include "dgf_test.h"
#include "lsu_order.h"

#if SPLIT_PRIV == PRV_U
#define USER_PAGE   PTE_U
#define OTHER_PAGE  0
#define CAUSE_ECALL CAUSE_ECALL_U
#else
#define USER_PAGE   0
#define OTHER_PAGE  PTE_U
#define CAUSE_ECALL CAUSE_ECALL_S
#endif

#if SPLIT_SV48
#define SPLIT_SATP SATP_MODE_SV48
#else
#define SPLIT_SATP SATP_MODE_SV39
#endif

#define GIGA_MAIN (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D | USER_PAGE)
#define WINDOW    0x40000000
#define PAGE(n)   (WINDOW + (n) * 4096)
#define LEAF      (PTE_V | PTE_A | PTE_D)
#define FILL      0x5a5a5a5a5a5a5a5a
#define STORED    0x0102030405060708
#define SENTINEL  0x6b6b6b6b6b6b6b6b

.macro MAP index, offset, flags
  la t0, pages
  li t1, \offset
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

/* the access at address behind the divides, then a load of the next page */
.macro SPLIT_STORE number, address, instruction
  CHECK \number
  li a0, \address
  li a2, (\address + 4096) & ~4095
  li a3, SENTINEL
  EXPECT_TRAP 1f
  ENTER_MODE SPLIT_PRIV, 2f
2:
  LATE t3, zero
3:
  \instruction
  ld a3, 0(a2)
  ecall
1:
.endm

.macro SPLIT_LOAD number, address, instruction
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

/* fail unless the dword at the data page's offset holds value */
.macro EXPECT_PHYSICAL page, offset, value
  la t0, pages
  li t1, (\page * 4096 + \offset)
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

/* a faulting access between pages lower and lower + 1 */
.macro EXPECT_FAULT cause, tval, lower
  EXPECT_MCAUSE \cause
  EXPECT_MEPC 3b
  EXPECT_MTVAL \tval
  EXPECT_PHYSICAL \lower, 4088, FILL
  EXPECT_PHYSICAL (\lower + 1), 0, FILL
  EXPECT a3, SENTINEL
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

  /* window pages: 1 read-only, 3 invalid, 5 of the other privilege */
  MAP 0, 0 * 4096, LEAF | PTE_R | PTE_W | USER_PAGE
  MAP 1, 1 * 4096, LEAF | PTE_R | USER_PAGE
  MAP 2, 2 * 4096, LEAF | PTE_R | PTE_W | USER_PAGE
  MAP 4, 4 * 4096, LEAF | PTE_R | PTE_W | USER_PAGE
  MAP 5, 5 * 4096, LEAF | PTE_R | PTE_W | OTHER_PAGE
  MAP 6, 6 * 4096, LEAF | PTE_R | PTE_W | USER_PAGE
  MAP 7, 7 * 4096, LEAF | PTE_R | PTE_W | USER_PAGE
  POINT l1_table, 0, l0_table
#if SPLIT_SV48
  POINT root_table, 0, upper_table
  POINT upper_table, 1, l1_table
  la t0, upper_table
#else
  POINT root_table, 1, l1_table
  la t0, root_table
#endif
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

  /* stores whose upper half faults, then whose lower half faults */
  SPLIT_STORE 1, PAGE(1) - 3, "sd a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, PAGE(1), 0
  SPLIT_STORE 2, PAGE(2) - 1, "sh a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, PAGE(2) - 1, 1
  SPLIT_STORE 3, PAGE(3) - 2, "sw a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, PAGE(3), 2
  SPLIT_STORE 4, PAGE(4) - 4, "fsd fa1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, PAGE(4) - 4, 3
  SPLIT_STORE 5, PAGE(5) - 7, "sd a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, PAGE(5), 4
  SPLIT_STORE 6, PAGE(6) - 1, "sw a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE, PAGE(6) - 1, 5

  /* both pages writable */
  SPLIT_STORE 7, PAGE(7) - 5, "sd a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL
  EXPECT_PHYSICAL 6, 4088, 0x04050607085a5a5a
  EXPECT_PHYSICAL 7, 0, 0x5a5a5a5a5a010203
  EXPECT a3, 0x5a5a5a5a5a010203

  /* a load into the read-only page needs no write */
  SPLIT_LOAD 8, PAGE(1) - 3, "ld a3, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL
  EXPECT a3, FILL

  /* loads whose upper half faults, then whose lower half faults */
  SPLIT_LOAD 9, PAGE(3) - 2, "lw a3, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE, PAGE(3), 2
  SPLIT_LOAD 10, PAGE(4) - 1, "lh a3, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE, PAGE(4) - 1, 3
  SPLIT_LOAD 11, PAGE(5) - 6, "ld a3, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE, PAGE(5), 4
  fmv.d.x fa3, a3
  SPLIT_LOAD 12, PAGE(6) - 4, "fld fa3, 0(a0)"
  fmv.x.d a3, fa3
  EXPECT_FAULT CAUSE_LOAD_PAGE, PAGE(6) - 4, 5

  csrw satp, zero
  sfence.vma
  PASS

  .bss
  .align 12
root_table:
  .zero 4096
upper_table:
  .zero 4096
l1_table:
  .zero 4096
l0_table:
  .zero 4096
pages:
  .zero 8 * 4096
pages_end:
