/*
 * A 2 MiB superpage that PMP does not cover uniformly: one 4 KiB piece of
 * it is read-only for S-mode. S-mode reads and writes two other pieces, so
 * the translation may be held as separate 4 KiB entries. M-mode then clears
 * W in the superpage's leaf and runs sfence.vma on the superpage's base
 * address alone, and every store into the superpage must page-fault,
 * including one to a piece other than the first.
 */
#include "dgf_test.h"

#define GIGA_MAIN    (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define SUPER        0x40200000
#define PIECE_A      (SUPER + 0x0000)
#define PIECE_B      (SUPER + 0x1000)
#define PIECE_C      (SUPER + 0x2000)
#define LEAF_FLAGS   (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define VALUE_A      0x0a0a0a0a0a0a0a0a
#define VALUE_B      0x0b0b0b0b0b0b0b0b
#define VALUE_C      0x0c0c0c0c0c0c0c0c
#define PMP_R        0x01
#define PMP_RWX      0x07
#define PMP_NAPOT    0x18

/* run one S-mode instruction on address a0 and come back on its trap */
.macro S_RUN number, address, instruction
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

/* dword at offset of the physical piece into reg */
.macro PHYSICAL reg, piece, offset
  la \reg, superpage
  li t6, (\piece - SUPER) + \offset
  add \reg, \reg, t6
  ld \reg, 0(\reg)
.endm

  .text
  .globl main
main:
  /* piece contents */
  la t0, superpage
  li t1, VALUE_A
  sd t1, 0(t0)
  sd zero, 8(t0)
  sd zero, 16(t0)
  li t2, 0x1000
  add t0, t0, t2
  li t1, VALUE_B
  sd t1, 0(t0)
  sd zero, 8(t0)
  sd zero, 16(t0)
  add t0, t0, t2
  li t1, VALUE_C
  sd t1, 0(t0)
  sd zero, 8(t0)
  sd zero, 16(t0)

  /* main memory as a gigapage, the superpage as a 2 MiB leaf */
  la t0, root_table
  li t1, GIGA_MAIN
  sd t1, 16(t0)
  la t1, l1_table
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  sd t1, 8(t0)
  la s0, l1_table + 8
  la t1, superpage
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, LEAF_FLAGS
  sd t1, 0(s0)

  /*
   * Piece C read-only for S-mode, everything else open. pmpaddr1 is written
   * after its entry becomes NAPOT, so that it reads back in full.
   */
  la t0, superpage
  li t1, 0x2000
  add t0, t0, t1
  srli t0, t0, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr0, t0
  li t0, ((PMP_NAPOT | PMP_RWX) << 8) | PMP_NAPOT | PMP_R
  csrw pmpcfg0, t0
  li t0, -1
  csrw pmpaddr1, t0

  la t0, root_table
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  /* S-mode reads and writes of pieces A and B */
  S_RUN 1, PIECE_A, "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_A
  S_RUN 2, PIECE_B, "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_B
  S_RUN 3, PIECE_A + 8, "sd a0, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  PHYSICAL t0, PIECE_A, 8
  EXPECT t0, PIECE_A + 8
  S_RUN 4, PIECE_B + 8, "sd a0, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  PHYSICAL t0, PIECE_B, 8
  EXPECT t0, PIECE_B + 8

  /* piece C is readable but PMP refuses the store */
  S_RUN 5, PIECE_C, "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_C
  S_RUN 6, PIECE_C + 8, "sd a0, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_ACCESS
  PHYSICAL t0, PIECE_C, 8
  bnez t0, dgf_fail

  /* write permission withdrawn, flushed by the base address only */
  CHECK 7
  ld t0, 0(s0)
  andi t0, t0, ~PTE_W
  sd t0, 0(s0)
  li t0, SUPER
  sfence.vma t0, zero

  S_RUN 8, PIECE_B + 16, "sd a0, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE
  PHYSICAL t0, PIECE_B, 16
  bnez t0, dgf_fail
  S_RUN 9, PIECE_A + 16, "sd a0, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE
  PHYSICAL t0, PIECE_A, 16
  bnez t0, dgf_fail
  S_RUN 10, PIECE_C + 16, "sd a0, 0(a0)"
  EXPECT_FAULT CAUSE_STORE_PAGE
  S_RUN 11, PIECE_B, "ld a1, 0(a0)"
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, VALUE_B

  /* back to the start-up state */
  csrw satp, zero
  sfence.vma
  li t0, -1
  csrw pmpaddr0, t0
  li t0, PMP_NAPOT | PMP_RWX
  csrw pmpcfg0, t0
  PASS

  .bss
  .balign 4096
root_table:
  .zero 4096
l1_table:
  .zero 4096

  .section .noinit, "aw", @nobits
  .balign 0x200000
superpage:
  .zero 0x4000
