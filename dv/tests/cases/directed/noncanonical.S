#include "dgf_test.h"

#define GIGA_MAIN  (((DGF_MAIN_BASE >> 12) << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D)
#define SV39_HOLE  0x0000004000000000
#define SV48_ALIAS 0x0000004080000000
#define SV48_HOLE  0x0000800000000000
#define HIGH_ALIAS 0xffffffff80000000

/* enter S-mode at label; the next trap comes back to resume */
.macro S_RUN label, resume
  EXPECT_TRAP \resume
  ENTER_MODE PRV_S, \label
.endm

/* load through an alias of magic in S-mode and check the value */
.macro S_LOAD_ALIAS number, alias
  CHECK \number
  la a0, magic
  li t0, DGF_MAIN_BASE
  sub a0, a0, t0
  li t0, \alias
  add a0, a0, t0
  S_RUN 2f, 1f
2:
  ld a1, 0(a0)
  ecall
1:
  EXPECT_MCAUSE CAUSE_ECALL_S
  EXPECT a1, 0x0123456789abcdef
.endm

/* an access in S-mode that must fault with cause */
.macro S_FAULT number, cause, address, instruction
  CHECK \number
  li a0, \address
  S_RUN 2f, 1f
2:
  \instruction
  FAIL
1:
  EXPECT_MCAUSE \cause
  EXPECT_MEPC 2b
.endm

  .text
  .globl main
main:
  /* bare: the upper bits are not ignored */
  CHECK 1
  li a0, 0x8000000080000000
  EXPECT_TRAP 1f
2:
  ld a1, 0(a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT_MEPC 2b

  CHECK 2
  li a0, HIGH_ALIAS
  EXPECT_TRAP 1f
2:
  sw a1, 0(a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_STORE_ACCESS
  EXPECT_MEPC 2b

  CHECK 3
  li a0, 0x0001000080000000
  EXPECT_TRAP 1f
2:
  lbu a1, 0(a0)
  FAIL
1:
  EXPECT_MCAUSE CAUSE_LOAD_ACCESS
  EXPECT_MEPC 2b

  CHECK 4
  la a0, 3f
  li t0, 0x8000000000000000
  or a0, a0, t0
  EXPECT_TRAP 1f
  jr a0
3:
  FAIL
1:
  EXPECT_MCAUSE CAUSE_FETCH_ACCESS

  /* Sv39: main memory at its own address and at -2 GiB */
  la t0, sv39_root
  li t1, GIGA_MAIN
  sd t1, 2*8(t0)
  li t3, 510*8
  add t3, t3, t0
  sd t1, 0(t3)
  srli t0, t0, 12
  li t1, SATP_MODE_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  S_LOAD_ALIAS 10, HIGH_ALIAS
  S_FAULT 11, CAUSE_LOAD_PAGE, SV39_HOLE, "ld a1, 0(a0)"
  S_FAULT 12, CAUSE_STORE_PAGE, SV39_HOLE + 8, "sd a1, 0(a0)"
  S_FAULT 13, CAUSE_LOAD_PAGE, SV48_ALIAS, "lw a1, 0(a0)"
  S_FAULT 14, CAUSE_LOAD_PAGE, 0x8000000080000000, "ld a1, 0(a0)"
  S_FAULT 15, CAUSE_STORE_PAGE, 0x7fffffff80000000, "amoswap.d a1, a1, (a0)"
  S_FAULT 16, CAUSE_LOAD_PAGE, 0xffffffc000000000 - 8, "ld a1, 0(a0)"

  CHECK 17
  li a0, SV39_HOLE + 0x100
  S_RUN 2f, 1f
2:
  jr a0
  FAIL
1:
  EXPECT_MCAUSE CAUSE_FETCH_PAGE

  /* Sv48: the Sv39 hole is now mapped */
  la t0, sv48_root
  la t1, sv48_low
  srli t2, t1, 12
  slli t2, t2, 10
  ori t2, t2, PTE_V
  sd t2, 0(t0)
  la t1, sv48_high
  srli t2, t1, 12
  slli t2, t2, 10
  ori t2, t2, PTE_V
  li t3, 511*8
  add t3, t3, t0
  sd t2, 0(t3)
  li t2, GIGA_MAIN
  la t1, sv48_low
  sd t2, 2*8(t1)
  li t3, 0x102*8
  add t3, t3, t1
  sd t2, 0(t3)
  la t1, sv48_high
  li t3, 510*8
  add t3, t3, t1
  sd t2, 0(t3)
  srli t0, t0, 12
  li t1, SATP_MODE_SV48
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  S_LOAD_ALIAS 20, SV48_ALIAS
  S_LOAD_ALIAS 21, HIGH_ALIAS
  S_FAULT 22, CAUSE_LOAD_PAGE, SV48_HOLE, "ld a1, 0(a0)"
  S_FAULT 23, CAUSE_STORE_PAGE, SV48_HOLE + 0x80000000, "sb a1, 0(a0)"
  S_FAULT 24, CAUSE_LOAD_PAGE, 0x0001000080000000, "ld a1, 0(a0)"
  S_FAULT 25, CAUSE_LOAD_PAGE, 0xfffe000080000000, "lhu a1, 0(a0)"

  CHECK 26
  li a0, SV48_HOLE + 0x80000000
  S_RUN 2f, 1f
2:
  jalr a0
  FAIL
1:
  EXPECT_MCAUSE CAUSE_FETCH_PAGE

  csrw satp, zero
  sfence.vma
  PASS

  .data
  .align 3
magic:
  .dword 0x0123456789abcdef

  .bss
  .align 12
sv39_root:
  .zero 4096
sv48_root:
  .zero 4096
sv48_low:
  .zero 4096
sv48_high:
  .zero 4096
