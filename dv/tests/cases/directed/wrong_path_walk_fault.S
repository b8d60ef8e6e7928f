/*
 * A load on the wrong path of a mispredicted branch misses the DTLB on an
 * unmapped page, and its walk faults. The branch waits for a load of a line
 * that is not in any cache, and seven earlier passes teach the predictor that
 * it falls through to the load, which then read a mapped page. On the last
 * pass the load's address is the unmapped page and the branch jumps over it.
 * Nothing may trap, the walk counter must show the wrong-path walk, and the
 * fault must leave no TLB entry: once the page is mapped, with a sfence.vma
 * for another page only, a load from it returns the new page's data. The
 * last pass reads its branch condition from a page of its own, which the
 * prefetcher cannot have brought in, since it never crosses a page.
 */
#include "dgf_test.h"

#define GIGA_MAIN   (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define WINDOW      0x40000000
#define PAGE(n)     (WINDOW + (n) * 4096)
#define LEAF        (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define PASSES      8
#define VALUE_A     0x1122334455667788
#define VALUE_B     0x99aabbccddeeff00
#define EVENT_WALK  19

/* leaf for the physical page at label into l0[index] */
.macro MAP index, label
  la t0, \label
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, LEAF
  la t1, l0_table
  sd t0, (\index * 8)(t1)
.endm

/*
 * run the passes in S-mode with the unmapped page as the last address; s4
 * returns the walks counted across them and s3 the sum of the loads
 */
.macro WRONG_PATH number, bad_page, first_line, cold_line
  CHECK \number
  li s1, PAGE(0)
  li s5, PAGE(\bad_page) - PAGE(0)
  la s2, cond_lines + (\first_line * 64)
  la s6, \cold_line
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  ld t0, 0(s1)
  la t0, cond_lines
  ld t0, 0(t0)
  li s0, PASSES
  li s3, 0
  csrr s4, hpmcounter3
3:
  addi s0, s0, -1
  seqz t2, s0
  neg t2, t2
  sub t4, s6, s2
  and t4, t4, t2
  add t4, s2, t4
  ld t1, 0(t4)
  addi s2, s2, 64
  and t2, t2, s5
  add a2, s1, t2
  bnez t1, 4f
  ld t3, 0(a2)
  add s3, s3, t3
4:
  bnez s0, 3b
  csrr t0, hpmcounter3
  sub s4, t0, s4
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  li t0, (PASSES - 1) * VALUE_A
  bne s3, t0, dgf_fail
  CHECK (10 + \number)
  beqz s4, dgf_fail
.endm

/* map the page without flushing it, then read it from S-mode */
.macro REMAPPED number, index
  CHECK \number
  MAP \index, page_b
  li t0, PAGE(0)
  sfence.vma t0, zero
  li a0, PAGE(\index)
  li a1, 0
  EXPECT_TRAP 1f
  ENTER_MODE PRV_S, 2f
2:
  ld a1, 0(a0)
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_B
.endm

  .text
  .globl main
main:
  la t0, page_a
  li t1, VALUE_A
  sd t1, 0(t0)
  la t0, page_b
  li t1, VALUE_B
  sd t1, 0(t0)

  /* Sv39: main memory as one gigapage, page 0 of the window mapped */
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
  MAP 0, page_a

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  /* walks on counter 3, readable from S-mode */
  li t0, EVENT_WALK
  csrw mhpmevent3, t0
  csrw mhpmcounter3, zero
  li t0, -1
  csrw mcounteren, t0
  csrw mcountinhibit, zero

  WRONG_PATH 1, 1, 1, cold_line_1
  WRONG_PATH 2, 2, (1 + PASSES), cold_line_2
  REMAPPED 3, 1
  REMAPPED 4, 2

  csrw satp, zero
  sfence.vma
  PASS

  /* loaded with the program and never written, so every line starts cold */
  .data
  .align 6
cond_lines:
  .rept 2 * PASSES + 1
  .dword 0
  .zero 56
  .endr
  .align 12
cold_line_1:
  .dword 1
  .zero 4088
cold_line_2:
  .dword 1
  .zero 4088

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
