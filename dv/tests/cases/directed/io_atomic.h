/*
 * Body of the io_atomic programs, which define IO_LEVELS first: 0 for bare
 * M-mode, or 3 or 4 for S-mode under Sv39 or Sv48 through leaves that map
 * I/O pages.
 *
 * LR to I/O takes a load access fault, and SC and AMOs take a store/AMO
 * access fault, with the access address in mtval and the destination left
 * alone. A misaligned one takes the address-misaligned exception of its type
 * instead. One page is unmapped I/O and the other is the ordering device,
 * which answers. The testbench fails a line transfer outside main memory
 * and an uncached read whose data no load retires, so either request is
 * caught.
 */
#include "dgf_test.h"

#define SENTINEL   0x6b6b6b6b6b6b6b6b
#define DEVICE     0x0123456789abcdef
#define OPERAND    0x11
#define IO_LEAF    (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define GIGA_MAIN  (((DGF_MAIN_BASE >> 12) << 10) | IO_LEAF | PTE_X)

#if IO_LEVELS
#define WINDOW     0x40000000
#define IO_LOW     (WINDOW + 0x200)
#define IO_DEVICE  (WINDOW + 0x1000)
#define IO_ECALL   CAUSE_ECALL_S
#else
#define IO_LOW     0x200
#define IO_DEVICE  DGF_ORDER_BASE
#define IO_ECALL   CAUSE_ECALL_M
#endif

/* the instruction at address, in the mode under test, must fault with cause */
.macro IO_ATOMIC number, cause, address, instruction, before=nop
  CHECK \number
  li s2, \address
  EXPECT_TRAP 1f
#if IO_LEVELS
  ENTER_MODE PRV_S, 3f
#endif
3:
  \before
2:
  \instruction
  ecall
1:
  EXPECT_MCAUSE \cause
  EXPECT_MEPC 2b
  TRAP_FIELD t5, DGF_TRAP_MTVAL
  bne t5, s2, dgf_fail
.endm

.macro POINT table, index, target
  la t0, \target
  srli t0, t0, 12
  slli t0, t0, 10
  ori t0, t0, PTE_V
  la t1, \table
  sd t0, (\index * 8)(t1)
.endm

.macro LEAF index, physical
  li t0, (((\physical) >> 12) << 10) | IO_LEAF
  la t1, l0_table
  sd t0, (\index * 8)(t1)
.endm

  .text
  .globl main
main:
  li s0, DGF_ORDER_BASE
  li s1, DEVICE
  sd s1, 0(s0)
  sd s1, 8(s0)

#if IO_LEVELS
  /* the window's first page maps physical page 0, its second the device */
  LEAF 0, 0
  LEAF 1, DGF_ORDER_BASE
  POINT l1_table, 0, l0_table
#if IO_LEVELS == 4
  POINT root_table, 0, upper_table
  POINT upper_table, 1, l1_table
  la t0, upper_table
#else
  POINT root_table, 1, l1_table
  la t0, root_table
#endif
  li t1, GIGA_MAIN
  sd t1, 16(t0)

  la t0, root_table
  srli t0, t0, 12
#if IO_LEVELS == 4
  li t1, SATP_MODE_SV48
#else
  li t1, SATP_MODE_SV39
#endif
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
#endif

  li a0, SENTINEL
  li a1, SENTINEL + 1
  li a2, SENTINEL + 2
  li a3, SENTINEL + 3
  li a4, OPERAND

  /* lr */
  IO_ATOMIC 1, CAUSE_LOAD_ACCESS, IO_LOW, "lr.d a0, (s2)"
  IO_ATOMIC 2, CAUSE_LOAD_ACCESS, IO_LOW, "lr.w a1, (s2)"
  IO_ATOMIC 3, CAUSE_LOAD_ACCESS, IO_DEVICE, "lr.d a0, (s2)"
  IO_ATOMIC 4, CAUSE_LOAD_ACCESS, IO_DEVICE + 8, "lr.w a1, (s2)"
  EXPECT a0, SENTINEL
  EXPECT a1, SENTINEL + 1

  /* sc, with and without a reservation on main memory */
  IO_ATOMIC 5, CAUSE_STORE_ACCESS, IO_LOW, "sc.d a2, a4, (s2)"
  IO_ATOMIC 6, CAUSE_STORE_ACCESS, IO_DEVICE, "sc.w a2, a4, (s2)"
  la s3, reserved
  IO_ATOMIC 7, CAUSE_STORE_ACCESS, IO_DEVICE, "sc.d a2, a4, (s2)", "lr.d a1, (s3)"
  EXPECT a2, SENTINEL + 2

  /* amo */
  IO_ATOMIC 8, CAUSE_STORE_ACCESS, IO_LOW, "amoadd.d a3, a4, (s2)"
  IO_ATOMIC 9, CAUSE_STORE_ACCESS, IO_LOW, "amoswap.w a3, a4, (s2)"
  IO_ATOMIC 10, CAUSE_STORE_ACCESS, IO_DEVICE, "amoor.d a3, a4, (s2)"
  IO_ATOMIC 11, CAUSE_STORE_ACCESS, IO_DEVICE + 4, "amomaxu.w a3, a4, (s2)"
  EXPECT a3, SENTINEL + 3

  /* misaligned, which goes ahead of the i/o check */
  IO_ATOMIC 12, CAUSE_MISALIGNED_LOAD, IO_DEVICE + 4, "lr.d a0, (s2)"
  IO_ATOMIC 13, CAUSE_MISALIGNED_LOAD, IO_LOW + 2, "lr.w a0, (s2)"
  IO_ATOMIC 14, CAUSE_MISALIGNED_STORE, IO_DEVICE + 2, "sc.w a2, a4, (s2)"
  IO_ATOMIC 15, CAUSE_MISALIGNED_STORE, IO_LOW + 4, "sc.d a2, a4, (s2)", "lr.d a1, (s3)"
  IO_ATOMIC 16, CAUSE_MISALIGNED_STORE, IO_DEVICE + 4, "amoadd.d a3, a4, (s2)"
  IO_ATOMIC 17, CAUSE_MISALIGNED_STORE, IO_DEVICE + 2, "amoswap.w a3, a4, (s2)"
  EXPECT a0, SENTINEL
  EXPECT a2, SENTINEL + 2
  EXPECT a3, SENTINEL + 3

  /* the device was neither read into a register nor written */
  CHECK 18
  ld t0, 0(s0)
  bne t0, s1, dgf_fail
  ld t0, 8(s0)
  bne t0, s1, dgf_fail

  /* lr and sc to main memory still pair up in the same mode */
  CHECK 19
  la s3, reserved
  li t0, SENTINEL
  sd t0, 0(s3)
  EXPECT_TRAP 1f
#if IO_LEVELS
  ENTER_MODE PRV_S, 2f
#endif
2:
  lr.d a0, (s3)
  sc.d a2, a4, (s3)
  ecall
1:
  EXPECT_MCAUSE IO_ECALL
  EXPECT a0, SENTINEL
  EXPECT a2, 0
  ld t0, 0(s3)
  EXPECT t0, OPERAND

#if IO_LEVELS
  csrw satp, zero
  sfence.vma
#endif
  PASS

  .data
  .align 6
reserved:
  .dword 0

#if IO_LEVELS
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
#endif
