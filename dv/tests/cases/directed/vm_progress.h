#ifndef VM_PROGRESS_H
#define VM_PROGRESS_H

/*
 * The first 2 MiB of main memory are mapped page by page to themselves, so
 * every page of code and data takes an L1 TLB entry of its own. S-mode then
 * runs the sweeps that the including file turns on, with more pages in
 * flight than an L1 TLB holds, and must finish.
 */

#define PAGE_BYTES   4096
#define DATA_PAGES   48
#define CODE_PAGES   40
#define PASSES       4
#define MAPPED_BYTES 0x200000
#define OFFSET_A     0x140
#define OFFSET_B     0x7c8
#define LEAF         (PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define L1_TLB_PAGES 32
#define EVENT_ITLB_MISS 3
#define EVENT_DTLB_MISS 5

/* the first dword of line A of data page p */
#define VALUE_A(p)   (7 * (p) + 5)

#ifndef DATA_SWEEP
#define DATA_SWEEP 0
#endif
#ifndef CODE_SWEEP
#define CODE_SWEEP 0
#endif

#define SUM_PAGES(count)  ((count) * ((count) - 1) / 2)
#define SUM_PASSES        SUM_PAGES(PASSES)
#define SWEEP_A_SUM       (PASSES * (7 * SUM_PAGES(DATA_PAGES) + 5 * DATA_PAGES))
#define SWEEP_B_SUM       (DATA_PAGES * SUM_PASSES)
#define CHAIN_SUM         (PASSES * SUM_PAGES(CODE_PAGES + 2))
#define CHAIN_A_SUM       (PASSES * (14 * SUM_PAGES(CODE_PAGES) + CODE_PAGES * (7 * 8 + 10)))
#define CHAIN_B_SUM       (CODE_PAGES * (SUM_PASSES + PASSES))

/*
 * Fewest misses that each L1 TLB must launch when a pass visits more pages
 * than it holds, whatever it replaces: every page once, then in each later
 * pass the pages that cannot have stayed. The code chain also runs the loop
 * page.
 */
#define LEAST_MISSES(pages) ((pages) + (PASSES - 1) * ((pages) - L1_TLB_PAGES))
#define LEAST_ITLB_MISSES (CODE_SWEEP * LEAST_MISSES(CODE_PAGES + 1))
#define LEAST_DTLB_MISSES (DATA_SWEEP * LEAST_MISSES(DATA_PAGES))

/* what s0, s2 and s1 must hold at the end */
#define EXPECT_A (DATA_SWEEP * SWEEP_A_SUM + DATA_SWEEP * CODE_SWEEP * CHAIN_A_SUM)
#define EXPECT_B (DATA_SWEEP * SWEEP_B_SUM + DATA_SWEEP * CODE_SWEEP * CHAIN_B_SUM)
#define EXPECT_CHAIN (CODE_SWEEP * CHAIN_SUM)

/* point entry of table at the next level's table */
.macro POINT table, entry, next
  la t0, \next
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  la t1, \table
  sd t0, (\entry * 8)(t1)
.endm

  .text
  .globl main
main:
  CHECK 1
  la t0, _end
  li t1, DGF_MAIN_BASE + MAPPED_BYTES
  bgtu t0, t1, dgf_fail

  /* data pages */
  la t0, data_pages
  li t1, DATA_PAGES
  li t2, 5
1:
  sd t2, OFFSET_A(t0)
  sd zero, OFFSET_B(t0)
  addi t2, t2, 7
  li t3, PAGE_BYTES
  add t0, t0, t3
  addi t1, t1, -1
  bnez t1, 1b

  /* identity leaves */
  la t0, leaf_table
  li t1, DGF_MAIN_BASE >> 12
  li t2, MAPPED_BYTES / PAGE_BYTES
1:
  slli t3, t1, 10
  ori t3, t3, LEAF
  sd t3, 0(t0)
  addi t0, t0, 8
  addi t1, t1, 1
  addi t2, t2, -1
  bnez t2, 1b

#if LEVELS == 4
  POINT root_table, 0, level2_table
  POINT level2_table, 2, level1_table
#else
  POINT root_table, 2, level1_table
#endif
  POINT level1_table, 0, leaf_table

  la t0, root_table
  srli t0, t0, 12
#if LEVELS == 4
  li t1, SATP_MODE_SV48
#else
  li t1, SATP_MODE_SV39
#endif
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  li t0, EVENT_ITLB_MISS
  csrw mhpmevent3, t0
  li t0, EVENT_DTLB_MISS
  csrw mhpmevent4, t0
  csrw mhpmcounter3, zero
  csrw mhpmcounter4, zero
  csrw mcountinhibit, zero

  /* sweeps in S-mode, back by ecall */
  CHECK 2
  li s0, 0
  li s1, 0
  li s2, 0
  li s3, 0
  EXPECT_TRAP .Lback
  ENTER_MODE PRV_S, .Lsupervisor

.Lback:
  csrw satp, zero
  sfence.vma
  CHECK 3
  EXPECT_MCAUSE CAUSE_ECALL_S
  CHECK 4
  li t0, EXPECT_A
  bne s0, t0, dgf_fail
  CHECK 5
  li t0, EXPECT_B
  bne s2, t0, dgf_fail
  CHECK 6
  li t0, EXPECT_CHAIN
  bne s1, t0, dgf_fail
  CHECK 7
  csrr t1, mhpmcounter3
  li t0, LEAST_ITLB_MISSES
  bltu t1, t0, dgf_fail
  CHECK 8
  csrr t1, mhpmcounter4
  li t0, LEAST_DTLB_MISSES
  bltu t1, t0, dgf_fail
  PASS

.Lsupervisor:
  li a4, PAGE_BYTES
  li a5, 0
  li s4, PASSES
.Lpass:
  addi a5, a5, 1

#if CODE_SWEEP
  /* one chunk a page, each jumping to the next */
  la a1, data_pages
  la a2, data_pages + 8 * PAGE_BYTES
  j .Lchain
  .balign PAGE_BYTES
.Lchain:
  .set chunk, 1
  .rept CODE_PAGES
  addi s1, s1, chunk
#if DATA_SWEEP
  ld t1, OFFSET_A(a1)
  ld t3, OFFSET_A(a2)
  ld t2, OFFSET_B(a1)
  sd a5, OFFSET_B(a1)
  add s0, s0, t1
  add s0, s0, t3
  add s2, s2, t2
  add a1, a1, a4
  add a2, a2, a4
#endif
  j 9f
  .balign PAGE_BYTES
9:
  .set chunk, chunk + 1
  .endr
  addi s1, s1, chunk
#endif

#if DATA_SWEEP
  /* every load of line A independent of the others */
  la a1, data_pages
  .rept DATA_PAGES
  ld t1, OFFSET_A(a1)
  add a1, a1, a4
  add s0, s0, t1
  .endr

  /* line B holds the pass before this one, then this pass */
  la a1, data_pages
  .rept DATA_PAGES
  ld t2, OFFSET_B(a1)
  sd a5, OFFSET_B(a1)
  add a1, a1, a4
  add s2, s2, t2
  .endr
#endif

  addi s4, s4, -1
  beqz s4, 1f
  j .Lpass
1:
  ecall

  .bss
  .balign PAGE_BYTES
root_table:
  .zero PAGE_BYTES
level2_table:
  .zero PAGE_BYTES
level1_table:
  .zero PAGE_BYTES
leaf_table:
  .zero PAGE_BYTES

  .section .noinit, "aw", @nobits
  .balign PAGE_BYTES
data_pages:
  .zero DATA_PAGES * PAGE_BYTES

#endif
