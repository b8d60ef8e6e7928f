// tb-args: +mem_slow_lo=8f000000 +mem_slow_hi=8f001000 +mem_slow_latency=400 +expect_busy_sfence
/*
 * sfence.vma reaches the head while both walkers are busy. S-mode replaces
 * the level-1 pointer of a 4 KiB window with a store that waits in the store
 * queue behind a store miss, then runs sfence.vma, a load from the window and
 * a jump into it. Until the pointer store drains, walks follow the old
 * pointer to a table of invalid entries in a page that memory answers 400
 * cycles late, so the load's walk and the fetch's walk are both waiting when
 * the sfence.vma runs. They must be dropped: the load and the fetch take no
 * page fault, the load returns the new page's data, and so do later loads
 * made after the dropped walks have returned.
 */
#include "dgf_test.h"

#define GIGA_MAIN   (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define WINDOW      0x40000000
#define DATA_INDEX  5
#define CODE_INDEX  9
#define OLD_TABLE   0x8f000000
#define COLD_LINE   0x8e000000
#define VALUE_B     0x5b5b5b5b12345678

/* pointer or leaf entry for the page at label, into reg */
.macro ENTRY reg, label, flags
  la \reg, \label
  srli \reg, \reg, 12
  slli \reg, \reg, 10
  ori \reg, \reg, \flags
.endm

  .text
  .globl main
main:
  la t0, page_b
  li t1, VALUE_B
  sd t1, 0(t0)

  /* Sv39: main memory as a gigapage, the window through the old table */
  la t0, root_table
  li t1, GIGA_MAIN
  sd t1, 16(t0)
  ENTRY t1, l1_table, PTE_V
  sd t1, 8(t0)
  la t0, l1_table
  li t1, ((OLD_TABLE >> 12) << 10) | PTE_V
  sd t1, 0(t0)

  /* the new table maps the data page and the code page */
  la t0, new_table
  ENTRY t1, page_b, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
  sd t1, (DATA_INDEX * 8)(t0)
  ENTRY t1, window_code, PTE_V | PTE_R | PTE_X | PTE_A
  sd t1, (CODE_INDEX * 8)(t0)

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  CHECK 1
  li s6, COLD_LINE
  la s7, l1_table
  ENTRY s8, new_table, PTE_V
  li s9, WINDOW + DATA_INDEX * 4096
  li s10, WINDOW + CODE_INDEX * 4096
  li a3, 0
  li a4, 0
  li a5, 0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  sd zero, 0(s6)
  sd s8, 0(s7)
  sfence.vma
  ld a3, 0(s9)
  jr s10
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  CHECK 2
  EXPECT a3, VALUE_B
  CHECK 3
  EXPECT a4, VALUE_B
  CHECK 4
  EXPECT a5, VALUE_B

  csrw satp, zero
  sfence.vma
  PASS

  /* runs at the window address, so it uses no pc-relative address */
  .section .text.window, "ax", @progbits
  .align 12
window_code:
  ld a4, 0(s9)
  li t0, 300
3:
  addi t0, t0, -1
  bnez t0, 3b
  ld a5, 0(s9)
  ecall

  .bss
  .align 12
root_table:
  .zero 4096
l1_table:
  .zero 4096
new_table:
  .zero 4096
page_b:
  .zero 4096
