/*
 * A jump into I/O space must take an instruction access fault at the
 * target, with mtval holding it, and send nothing on the bus. A handler of
 * this test returns through ra, so the jump's own link write must have
 * retired. Then code at the top of main memory runs, and falls or
 * straddles into the I/O space above it.
 */
#include "dgf_test.h"

#define MAIN_TOP (DGF_MAIN_BASE + DGF_MAIN_SIZE)
#define TARGETS  8

  .text
  .globl main
main:
  mv s9, ra
  csrr s8, mtvec
  la t0, io_handler
  csrw mtvec, t0
  la s0, targets
  la s1, record
  li s2, TARGETS

  /* jalr to each target, recovered by the handler */
  CHECK 1
1:
  ld a0, 0(s0)
  ld a1, 8(s0)
  sd zero, 0(s1)
  li ra, 0
  jalr ra, 0(a1)
2:
  la t0, 2b
  bne ra, t0, dgf_fail
  ld t0, 0(s1)
  EXPECT t0, CAUSE_FETCH_ACCESS
  ld t0, 8(s1)
  bne t0, a0, dgf_fail
  ld t0, 16(s1)
  bne t0, a0, dgf_fail
  addi s0, s0, 16
  addi s2, s2, -1
  bnez s2, 1b

  /* compressed jumps */
  CHECK 2
  li a0, DGF_MAIN_BASE - 16
  sd zero, 0(s1)
  li ra, 0
  c.jalr a0
2:
  la t0, 2b
  bne ra, t0, dgf_fail
  ld t0, 16(s1)
  bne t0, a0, dgf_fail
  CHECK 3
  li a0, MAIN_TOP
  la ra, 3f
  sd zero, 0(s1)
  c.jr a0
  FAIL
3:
  ld t0, 0(s1)
  EXPECT t0, CAUSE_FETCH_ACCESS
  ld t0, 8(s1)
  bne t0, a0, dgf_fail

  csrw mtvec, s8

  /* two instructions at the top of main memory, then straight on */
  CHECK 4
  li s3, MAIN_TOP - 8
  li t0, 0x00158593
  sw t0, 0(s3)
  sw t0, 4(s3)
  fence.i
  li a1, 0
  EXPECT_TRAP 1f
  jr s3
1:
  EXPECT_MCAUSE CAUSE_FETCH_ACCESS
  TRAP_FIELD t0, DGF_TRAP_MEPC
  EXPECT t0, MAIN_TOP
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  EXPECT t0, MAIN_TOP
  EXPECT a1, 2

  /* a long instruction whose second half lies above main memory */
  CHECK 5
  li t0, 0x0585
  sh t0, 4(s3)
  li t0, 0x8593
  sh t0, 6(s3)
  fence.i
  li a1, 0
  EXPECT_TRAP 1f
  jr s3
1:
  EXPECT_MCAUSE CAUSE_FETCH_ACCESS
  TRAP_FIELD t0, DGF_TRAP_MEPC
  EXPECT t0, MAIN_TOP - 2
  TRAP_FIELD t0, DGF_TRAP_MTVAL
  EXPECT t0, MAIN_TOP
  EXPECT a1, 2

  mv ra, s9
  li a0, 0
  ret

/* record cause, mepc and mtval, then return to ra; t5 and t6 are free here */
  .balign 4
io_handler:
  la t5, record
  csrr t6, mcause
  sd t6, 0(t5)
  csrr t6, mepc
  sd t6, 8(t5)
  csrr t6, mtval
  sd t6, 16(t5)
  csrw mepc, ra
  mret

  .section .rodata
  .balign 8
/* the target, then the jump register that reaches it with the offset of zero */
targets:
  .dword 0x20000000, 0x20000000
  .dword 0x20000140, 0x20000141
  .dword 0x00400000, 0x00400000
  .dword 0x10002000, 0x10002000
  .dword DGF_MAIN_BASE - 4, DGF_MAIN_BASE - 4
  .dword MAIN_TOP, MAIN_TOP
  .dword 0xc0000000, 0xc0000001
  .dword 0xffffffffc0, 0xffffffffc0

  .bss
  .balign 8
record:
  .zero 24
