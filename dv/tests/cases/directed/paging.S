#include "dgf_test.h"

#define GIGA_MAIN   (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define WINDOW      0x40000000
#define PAGE(n)     (WINDOW + (n) * 4096)
#define MEGA_WINDOW (WINDOW + 0x200000)
#define LEAF        (PTE_V | PTE_A | PTE_D)
#define VALUE_A     0x1122334455667788
#define VALUE_B     0x99aabbccddeeff00

/* write the leaf for physical page label with flags into l0[index] */
.macro MAP index, label, flags
  la t0, \label
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, \flags
  la t1, l0_table
  sd t0, (\index * 8)(t1)
.endm

/* run one S-mode instruction on a0 and come back on its trap */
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

.macro EXPECT_FAULT cause
  EXPECT_MCAUSE \cause
  EXPECT_MEPC 2b
  TRAP_FIELD t5, DGF_TRAP_MTVAL
  bne t5, a0, dgf_fail
.endm

  .text
  .globl main
main:
  /* page contents */
  la t0, page_a
  li t1, VALUE_A
  sd t1, 0(t0)
  la t0, page_b
  li t1, VALUE_B
  sd t1, 0(t0)

  /* Sv39 tables: main memory as one gigapage, a 4 KiB window above 1 GiB */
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

  /* a megapage whose physical page number is not megapage aligned */
  li t1, (((DGF_MAIN_BASE + 0x1000) >> 12) << 10) | LEAF | PTE_R | PTE_W
  sd t1, 8(t0)

  MAP 0, page_a, LEAF | PTE_R | PTE_W
  MAP 1, page_a, LEAF | PTE_R
  MAP 2, page_a, LEAF | PTE_X
  MAP 3, page_a, LEAF | PTE_W
  MAP 4, page_a, PTE_A | PTE_D | PTE_R | PTE_W
  MAP 5, page_a, LEAF | PTE_U | PTE_R | PTE_W
  MAP 6, page_b, LEAF | PTE_R | PTE_W
  MAP 7, user_code, LEAF | PTE_U | PTE_R | PTE_X
  MAP 8, page_a, PTE_V

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  /* read-write page, then the same bytes through a read-only alias */
  S_ACCESS 1, PAGE(0) + 8, "sd a0, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  la t0, page_a
  ld t1, 8(t0)
  li t2, PAGE(0) + 8
  bne t1, t2, dgf_fail

  S_ACCESS 2, PAGE(1), "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_A

  S_ACCESS 3, PAGE(1) + 16, "sd a0, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE
  la t0, page_a
  ld t1, 16(t0)
  bnez t1, dgf_fail

  /* execute-only page, without and with MXR */
  S_ACCESS 4, PAGE(2), "ld a1, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE
  li t0, MSTATUS_MXR
  csrs mstatus, t0
  S_ACCESS 5, PAGE(2), "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_A
  li t0, MSTATUS_MXR
  csrc mstatus, t0

  /* write without read is reserved */
  S_ACCESS 6, PAGE(3), "ld a1, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE
  S_ACCESS 7, PAGE(3) + 24, "sw a1, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE

  /* invalid entry */
  S_ACCESS 8, PAGE(4) + 4, "lw a1, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE
  S_ACCESS 9, PAGE(4) + 0x80, "jr a0"
  EXPECT_MCAUSE CAUSE_FETCH_PAGE

  /* user page from S-mode, without and with SUM */
  S_ACCESS 10, PAGE(5), "ld a1, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE
  li t0, MSTATUS_SUM
  csrs mstatus, t0
  S_ACCESS 11, PAGE(5), "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_A
  S_ACCESS 12, PAGE(7), "jr a0"
  EXPECT_MCAUSE CAUSE_FETCH_PAGE
  li t0, MSTATUS_SUM
  csrc mstatus, t0

  /* fetch from a page without X */
  S_ACCESS 13, PAGE(0) + 0x100, "jr a0"
  EXPECT_MCAUSE CAUSE_FETCH_PAGE

  /* a different physical page */
  S_ACCESS 14, PAGE(6), "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_B

  /* misaligned megapage and a pointer at the last level */
  S_ACCESS 15, MEGA_WINDOW + 0x10, "ld a1, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE
  S_ACCESS 16, PAGE(8), "ld a1, 0(a0)"
  EXPECT_FAULT CAUSE_LOAD_PAGE

  /* U-mode code in the window */
  CHECK 17
  li a0, PAGE(5)
  EXPECT_TRAP 1f
  ENTER_MODE PRV_U, PAGE(7)
1:
  EXPECT_MCAUSE CAUSE_ECALL_U
  EXPECT a1, VALUE_A

  CHECK 18
  li a0, PAGE(0)
  EXPECT_TRAP 1f
  ENTER_MODE PRV_U, PAGE(7)
1:
  EXPECT_MCAUSE CAUSE_LOAD_PAGE
  TRAP_FIELD t5, DGF_TRAP_MEPC
  EXPECT t5, PAGE(7)

  /* remap a page, flush it by address, and back */
  MAP 6, page_a, LEAF | PTE_R | PTE_W
  sfence.vma
  S_ACCESS 19, PAGE(6), "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_A
  MAP 6, page_b, LEAF | PTE_R | PTE_W
  li t0, PAGE(6)
  sfence.vma t0, zero
  S_ACCESS 20, PAGE(6), "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_B

  /* Sv48 with the Sv39 root as its second level */
  la t0, sv48_root
  la t1, root_table
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  sd t1, 0(t0)
  srli t0, t0, 12
  li t1, SATP_MODE_SV48
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  S_ACCESS 21, PAGE(6), "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_B
  S_ACCESS 22, PAGE(1) + 32, "sd a0, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE

  csrw satp, zero
  sfence.vma
  PASS

  .section .text.user, "ax", @progbits
  .align 12
user_code:
  ld a1, 0(a0)
  ecall

  .bss
  .align 12
root_table:
  .zero 4096
l1_table:
  .zero 4096
l0_table:
  .zero 4096
sv48_root:
  .zero 4096
page_a:
  .zero 4096
page_b:
  .zero 4096
